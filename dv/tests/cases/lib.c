// =============================================================================
// lib.c
// memcpy, memset and memcmp for bare-metal programs
// =============================================================================

#include "kun_test.h"

// -----------------------------------------------------------------------------
// memcpy: doubleword copy when both pointers share alignment
// -----------------------------------------------------------------------------

void *memcpy(void *dest, const void *src, size_t n) {
  uint8_t *d = dest;
  const uint8_t *s = src;

  if ((((uintptr_t)d ^ (uintptr_t)s) & 7) == 0) {
    while (n && ((uintptr_t)d & 7)) {
      *d++ = *s++;
      n--;
    }
    uint64_t *dw = (uint64_t *)d;
    const uint64_t *sw = (const uint64_t *)s;
    while (n >= 32) {
      uint64_t a = sw[0];
      uint64_t b = sw[1];
      uint64_t c = sw[2];
      uint64_t e = sw[3];
      dw[0] = a;
      dw[1] = b;
      dw[2] = c;
      dw[3] = e;
      dw += 4;
      sw += 4;
      n -= 32;
    }
    while (n >= 8) {
      *dw++ = *sw++;
      n -= 8;
    }
    d = (uint8_t *)dw;
    s = (const uint8_t *)sw;
  }

  while (n--) {
    *d++ = *s++;
  }
  return dest;
}

// -----------------------------------------------------------------------------
// memset: doubleword fill after the unaligned head
// -----------------------------------------------------------------------------

void *memset(void *dest, int value, size_t n) {
  uint8_t *d = dest;
  uint64_t pattern = (uint8_t)value;

  pattern |= pattern << 8;
  pattern |= pattern << 16;
  pattern |= pattern << 32;

  while (n && ((uintptr_t)d & 7)) {
    *d++ = (uint8_t)value;
    n--;
  }
  uint64_t *dw = (uint64_t *)d;
  while (n >= 32) {
    dw[0] = pattern;
    dw[1] = pattern;
    dw[2] = pattern;
    dw[3] = pattern;
    dw += 4;
    n -= 32;
  }
  while (n >= 8) {
    *dw++ = pattern;
    n -= 8;
  }
  d = (uint8_t *)dw;
  while (n--) {
    *d++ = (uint8_t)value;
  }
  return dest;
}

// -----------------------------------------------------------------------------
// memcmp
// -----------------------------------------------------------------------------

int memcmp(const void *a, const void *b, size_t n) {
  const uint8_t *x = a;
  const uint8_t *y = b;

  for (; n; n--, x++, y++) {
    if (*x != *y) {
      return *x < *y ? -1 : 1;
    }
  }
  return 0;
}
