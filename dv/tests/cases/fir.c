#include <stdint.h>

#define TAPS 16
#define SAMPLES 128

static const int16_t coefficients[TAPS] = {
  -312, 1045, -2210, 3801, -5620, 9170, 14003, 32767,
  32767, 14003, 9170, -5620, 3801, -2210, 1045, -312,
};
static int16_t input[SAMPLES];
static int16_t direct[SAMPLES];
static int16_t transposed[SAMPLES];
static int16_t history[TAPS];
static volatile int taps_store = TAPS;
static volatile int32_t samples_store = SAMPLES;

static int16_t saturate16(int64_t value)
{
  if (value > 32767)
    return 32767;
  if (value < -32768)
    return -32768;
  return (int16_t)value;
}

/* q15 output, rounded to nearest with ties up */
static int16_t round_q15(int64_t accumulator)
{
  return saturate16((accumulator + (1 << 14)) >> 15);
}

static void fir_direct(void)
{
  for (int n = 0; n < SAMPLES; n++) {
    int64_t accumulator = 0;
    for (int k = 0; k < TAPS; k++) {
      if (n - k >= 0)
        accumulator += (int32_t)coefficients[k] * input[n - k];
    }
    direct[n] = round_q15(accumulator);
  }
}

/* circular history, indexed with a remainder on purpose */
static void fir_circular(void)
{
  int taps = taps_store;
  for (int k = 0; k < TAPS; k++)
    history[k] = 0;
  for (int n = 0; n < SAMPLES; n++) {
    history[n % taps] = input[n];
    int64_t accumulator = 0;
    for (int k = 0; k < TAPS; k++)
      accumulator += (int32_t)coefficients[k] * history[(n - k + taps) % taps];
    transposed[n] = round_q15(accumulator);
  }
}

int main(void)
{
  uint32_t state = 0x2545F491u;
  for (int n = 0; n < SAMPLES; n++) {
    state = state * 1103515245u + 12345u;
    int32_t noise = ((int32_t)(state >> 16) - 32768) / (n % 5 - 2 == 0 ? 1 : n % 5 - 2);
    int32_t tone = (n & 8) ? 12000 : -12000;
    input[n] = saturate16((int64_t)tone + noise);
  }

  fir_direct();
  fir_circular();

  int32_t energy = 0;
  for (int n = 0; n < SAMPLES; n++) {
    if (direct[n] != transposed[n])
      return 1 + n;
    energy += (direct[n] * direct[n]) / samples_store;
  }
  if (energy <= 0)
    return 200;
  return 0;
}
