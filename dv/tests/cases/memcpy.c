// =============================================================================
// memcpy.c
// memset and memcpy over several kilobytes
// =============================================================================

#include "kun_test.h"

#define BLOCK 4096

uint8_t source[BLOCK] __attribute__((aligned(64)));
uint8_t target[BLOCK + 64] __attribute__((aligned(64)));

static int same_words(const void *a, const void *b, size_t n) {
  const uint64_t *x = a;
  const uint64_t *y = b;
  for (size_t i = 0; i < n / 8; i++) {
    if (x[i] != y[i]) {
      return 0;
    }
  }
  return 1;
}

int main(void) {
  // Fill the source
  memset(source, 0x5A, BLOCK);
  CHECK(1, source[0] == 0x5A && source[BLOCK - 1] == 0x5A);
  for (int i = 0; i < BLOCK; i += 64) {
    source[i] = (uint8_t)(i >> 6);
  }

  // Aligned copy
  memcpy(target, source, BLOCK);
  CHECK(2, same_words(target, source, BLOCK));

  // Unaligned destination, byte by byte
  memset(target, 0, 256);
  memcpy(target + 3, source + 64, 200);
  CHECK(3, target[2] == 0 && target[3] == 1 && target[203] == 0);
  CHECK(4, memcmp(target + 3, source + 64, 200) == 0);

  // Odd-length fill with a short tail
  memset(target + 1000, 0xC3, 777);
  CHECK(5, target[999] == source[999] && target[1000] == 0xC3 && target[1776] == 0xC3);
  CHECK(6, target[1777] == source[1777]);
  return 0;
}
