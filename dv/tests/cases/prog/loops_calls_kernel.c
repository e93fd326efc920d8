// Compiled kernels for loops_calls
#include <stdint.h>

uint32_t crc32_bytes(const uint8_t *data, int length) {
  uint32_t crc = 0xffffffffu;
  for (int index = 0; index < length; index++) {
    crc ^= data[index];
    for (int bit = 0; bit < 8; bit++) {
      crc = (crc >> 1) ^ (0xedb88320u & -(crc & 1));
    }
  }
  return ~crc;
}

void insertion_sort(int32_t *values, int count) {
  for (int index = 1; index < count; index++) {
    int32_t key = values[index];
    int slot = index - 1;
    while (slot >= 0 && values[slot] > key) {
      values[slot + 1] = values[slot];
      slot--;
    }
    values[slot + 1] = key;
  }
}

int64_t matrix_trace_product(const int32_t *left, const int32_t *right, int size) {
  int64_t sum = 0;
  for (int row = 0; row < size; row++) {
    for (int column = 0; column < size; column++) {
      int64_t dot = 0;
      for (int inner = 0; inner < size; inner++) {
        dot += (int64_t)left[row * size + inner] * right[inner * size + column];
      }
      if (row == column) {
        sum += dot;
      }
    }
  }
  return sum;
}
