#include <stdint.h>

static uint8_t message[512];
static uint32_t table[256];

/* kept in memory so that the compiler emits real divides */
static volatile uint32_t modulus_store = 65521u;

static uint32_t crc32_bitwise(const uint8_t *data, int length)
{
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < length; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++)
      crc = (crc >> 1) ^ (0xEDB88320u & -(crc & 1u));
  }
  return ~crc;
}

static uint32_t crc32_table(const uint8_t *data, int length)
{
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < length; i++)
    crc = (crc >> 8) ^ table[(crc ^ data[i]) & 0xFFu];
  return ~crc;
}

static uint32_t adler32(const uint8_t *data, int length)
{
  uint32_t modulus = modulus_store;
  uint32_t a = 1, b = 0;
  for (int i = 0; i < length; i++) {
    a = (a + data[i]) % modulus;
    b = (b + a) % modulus;
  }
  return (b << 16) | a;
}

static uint32_t fletcher_unrolled(const uint8_t *data, int length)
{
  uint32_t a = 1, b = 0;
  for (int i = 0; i < length; i += 4) {
    for (int k = 0; k < 4; k++) {
      a += data[i + k];
      b += a;
    }
    a -= (a / modulus_store) * 65521u;
    b -= (b / modulus_store) * 65521u;
  }
  return (b << 16) | a;
}

int main(void)
{
  static const char check[] = "123456789";

  for (uint32_t n = 0; n < 256; n++) {
    uint32_t crc = n;
    for (int bit = 0; bit < 8; bit++)
      crc = (crc & 1u) ? (crc >> 1) ^ 0xEDB88320u : crc >> 1;
    table[n] = crc;
  }

  /* standard check value of crc-32 */
  if (crc32_bitwise((const uint8_t *)check, 9) != 0xCBF43926u)
    return 1;
  if (crc32_table((const uint8_t *)check, 9) != 0xCBF43926u)
    return 2;

  /* standard check value of adler-32 for the same string */
  if (adler32((const uint8_t *)check, 9) != 0x091E01DEu)
    return 3;

  uint32_t state = 0x12345678u;
  for (int i = 0; i < 512; i++) {
    state = state * 1664525u + 1013904223u;
    message[i] = (uint8_t)(state >> 24);
  }
  if (crc32_bitwise(message, 512) != crc32_table(message, 512))
    return 4;
  if (adler32(message, 512) != fletcher_unrolled(message, 512))
    return 5;
  return 0;
}
