// =============================================================================
// store_loop.c
// Store-heavy loop with several stores per iteration
// =============================================================================

#include "kun_test.h"

#define ROWS 256

volatile uint64_t table[ROWS][8];
volatile uint32_t narrow[ROWS];

int main(void) {
  uint64_t value = 0x9E3779B97F4A7C15ULL;

  for (int row = 0; row < ROWS; row++) {
    table[row][0] = value;
    table[row][1] = value ^ 1;
    table[row][2] = value + row;
    table[row][3] = value - row;
    table[row][4] = (uint64_t)row;
    table[row][5] = value >> 7;
    table[row][6] = value << 3;
    table[row][7] = ~value;
    narrow[row] = (uint32_t)value;
    value = value * 6364136223846793005ULL + 1442695040888963407ULL;
  }

  uint64_t sum = 0;
  for (int row = 0; row < ROWS; row += 17) {
    sum += table[row][4];
    CHECK(1, table[row][1] == (table[row][0] ^ 1));
    CHECK(2, table[row][7] == ~table[row][0]);
  }
  CHECK(3, sum == 0 + 17 + 34 + 51 + 68 + 85 + 102 + 119 + 136 + 153 + 170 + 187 + 204 + 221 + 238 + 255);
  return 0;
}
