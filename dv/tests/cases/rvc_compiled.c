#include <stdint.h>

#define MAX_ITEMS 32

int64_t sort_and_sum(const int32_t *items, int count) {
  int32_t sorted[MAX_ITEMS];

  for (int i = 0; i < count; i++) {
    int32_t value = items[i];
    int j = i;
    while (j > 0 && sorted[j - 1] > value) {
      sorted[j] = sorted[j - 1];
      j--;
    }
    sorted[j] = value;
  }

  int64_t sum = 0;
  for (int i = 0; i < count; i++) {
    sum += (int64_t)(i + 1) * sorted[i];
  }
  return sum;
}
