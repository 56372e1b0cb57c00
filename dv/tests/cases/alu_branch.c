// =============================================================================
// alu_branch.c
// Integer ALU operations, shifts, compares and branches
// =============================================================================

#include "kun_test.h"

#define COUNT 48

volatile uint64_t alu_out[16];
int64_t sort_data[COUNT];

static uint64_t lfsr_step(uint64_t x) {
  uint64_t bit = ((x >> 0) ^ (x >> 1) ^ (x >> 3) ^ (x >> 4)) & 1;
  return (x >> 1) | (bit << 63);
}

static uint64_t rotl(uint64_t x, unsigned n) {
  return (x << n) | (x >> (64 - n));
}

int main(void) {
  // Shifts, logic and 32-bit forms
  volatile uint64_t a = 0x0123456789ABCDEFULL;
  volatile uint64_t b = 0xFEDCBA9876543210ULL;
  volatile int64_t c = -12345;

  alu_out[0] = a + b;
  alu_out[1] = a ^ rotl(b, 13);
  alu_out[2] = (a & b) | (~a & 0xFF00FF00FF00FF00ULL);
  alu_out[3] = (uint64_t)(c >> 3);
  alu_out[4] = (uint64_t)c >> 3;
  alu_out[5] = (uint64_t)(int64_t)(int32_t)((uint32_t)a + (uint32_t)b);
  alu_out[6] = (uint64_t)(int64_t)((int32_t)a << 7);
  alu_out[7] = (uint64_t)(int64_t)((int32_t)b >> 5);

  CHECK(1, alu_out[0] == 0xFFFFFFFFFFFFFFFFULL);
  CHECK(2, alu_out[3] == (uint64_t)-1544LL);
  CHECK(3, alu_out[4] == 0x1FFFFFFFFFFFF9F8ULL);
  CHECK(4, alu_out[5] == 0xFFFFFFFFFFFFFFFFULL);

  // Signed and unsigned compares
  volatile int64_t neg = -1;
  volatile uint64_t big = 1;
  CHECK(5, neg < (int64_t)big);
  CHECK(6, (uint64_t)neg > big);
  CHECK(7, (neg < 0) + (big < 2) + (c < neg) == 3);

  // LFSR and a data-dependent branch pattern
  uint64_t x = 0xACE1ACE1ACE1ACE1ULL;
  uint64_t odd = 0;
  for (int i = 0; i < 200; i++) {
    x = lfsr_step(x);
    if (x & 1) {
      odd++;
    } else if (x & 2) {
      odd += 3;
    }
  }
  alu_out[8] = x;
  alu_out[9] = odd;

  // Insertion sort of pseudo-random values
  for (int i = 0; i < COUNT; i++) {
    x = lfsr_step(x) * 0x9E3779B97F4A7C15ULL;
    sort_data[i] = (int64_t)x >> 20;
  }
  for (int i = 1; i < COUNT; i++) {
    int64_t key = sort_data[i];
    int j = i - 1;
    while (j >= 0 && sort_data[j] > key) {
      sort_data[j + 1] = sort_data[j];
      j--;
    }
    sort_data[j + 1] = key;
  }
  for (int i = 1; i < COUNT; i++) {
    CHECK(8, sort_data[i - 1] <= sort_data[i]);
  }

  // Fibonacci with a jump table style switch
  uint64_t f0 = 0;
  uint64_t f1 = 1;
  for (int i = 0; i < 80; i++) {
    uint64_t next = f0 + f1;
    switch (i & 3) {
      case 0: f0 = f1; f1 = next; break;
      case 1: f0 = f1; f1 = next; break;
      case 2: f0 = f1; f1 = next; break;
      default: f0 = f1; f1 = next; break;
    }
  }
  alu_out[10] = f0;
  CHECK(9, f0 == 23416728348467685ULL);

  return 0;
}
