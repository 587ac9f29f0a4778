#include <stdint.h>

#define COUNT 96

static int32_t values[COUNT];
static int32_t copy[COUNT];
static volatile int32_t classes = 7;

static void insertion_sort(int32_t *data, int count)
{
  for (int i = 1; i < count; i++) {
    int32_t key = data[i];
    int j = i - 1;
    while (j >= 0 && data[j] > key) {
      data[j + 1] = data[j];
      j--;
    }
    data[j + 1] = key;
  }
}

static void quick_sort(int32_t *data, int low, int high)
{
  if (low >= high)
    return;
  int32_t pivot = data[(low + high) / 2];
  int i = low, j = high;
  while (i <= j) {
    while (data[i] < pivot)
      i++;
    while (data[j] > pivot)
      j--;
    if (i <= j) {
      int32_t swap = data[i];
      data[i] = data[j];
      data[j] = swap;
      i++;
      j--;
    }
  }
  quick_sort(data, low, j);
  quick_sort(data, i, high);
}

static int classify(int32_t value)
{
  switch (value % classes) {
  case 0: return 3;
  case 1: return 1;
  case 2: return 4;
  case 3: return 1;
  case 4: return 5;
  case 5: return 9;
  case -1: return 6;
  case -2: return 7;
  default: return 2;
  }
}

int main(void)
{
  uint32_t state = 2463534242u;
  int32_t sum = 0, xor = 0, weight = 0;

  for (int i = 0; i < COUNT; i++) {
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    values[i] = (int32_t)state >> (i & 15);
    copy[i] = values[i];
    sum += values[i];
    xor ^= values[i];
    weight += classify(values[i]);
  }

  insertion_sort(values, COUNT);
  quick_sort(copy, 0, COUNT - 1);

  int32_t sum_after = 0, xor_after = 0, weight_after = 0;
  for (int i = 0; i < COUNT; i++) {
    if (values[i] != copy[i])
      return 1;
    if (i > 0 && values[i - 1] > values[i])
      return 2;
    sum_after += values[i];
    xor_after ^= values[i];
    weight_after += classify(values[i]);
  }
  if (sum_after != sum || xor_after != xor)
    return 3;
  if (weight_after != weight)
    return 4;
  return 0;
}
