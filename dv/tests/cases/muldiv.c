// =============================================================================
// muldiv.c
// Multiply and divide, including the corner cases of the M extension
// =============================================================================

#include "kun_test.h"

volatile uint64_t muldiv_out[32];

static inline uint64_t mulh(int64_t a, int64_t b) {
  uint64_t r;
  __asm__ volatile("mulh %0, %1, %2" : "=r"(r) : "r"(a), "r"(b));
  return r;
}

static inline uint64_t mulhu(uint64_t a, uint64_t b) {
  uint64_t r;
  __asm__ volatile("mulhu %0, %1, %2" : "=r"(r) : "r"(a), "r"(b));
  return r;
}

static inline uint64_t mulhsu(int64_t a, uint64_t b) {
  uint64_t r;
  __asm__ volatile("mulhsu %0, %1, %2" : "=r"(r) : "r"(a), "r"(b));
  return r;
}

int main(void) {
  volatile int64_t sa = -7000000000123LL;
  volatile int64_t sb = 123456789;
  volatile uint64_t ua = 0xF000000000000001ULL;
  volatile uint64_t ub = 0x10;
  volatile int64_t zero = 0;
  volatile int64_t minus_one = -1;
  volatile int64_t most_negative = INT64_MIN;
  volatile int32_t wa = -100000;
  volatile int32_t wb = 333;

  // Products
  muldiv_out[0] = (uint64_t)(sa * sb);
  muldiv_out[1] = mulh(sa, sb);
  muldiv_out[2] = mulhu(ua, ub);
  muldiv_out[3] = mulhsu(-1, 2);
  muldiv_out[4] = (uint64_t)(int64_t)(wa * wb);
  CHECK(1, muldiv_out[2] == 0xF);
  CHECK(2, muldiv_out[3] == 0xFFFFFFFFFFFFFFFFULL);
  CHECK(3, (int64_t)muldiv_out[4] == -33300000LL);

  // Quotient and remainder identity
  for (int64_t n = -37; n <= 37; n += 7) {
    for (int64_t d = -5; d <= 5; d += 3) {
      volatile int64_t vn = n * 1000003;
      volatile int64_t vd = d;
      int64_t q = vn / vd;
      int64_t r = vn % vd;
      CHECK(4, q * vd + r == vn);
      uint64_t uq = (uint64_t)vn / (uint64_t)vd;
      uint64_t ur = (uint64_t)vn % (uint64_t)vd;
      CHECK(5, uq * (uint64_t)vd + ur == (uint64_t)vn);
      int32_t wq = (int32_t)vn / (int32_t)vd;
      int32_t wr = (int32_t)vn % (int32_t)vd;
      CHECK(6, (int32_t)(wq * (int32_t)vd + wr) == (int32_t)vn);
    }
  }

  // Division by zero and overflow do not trap
  int64_t q;
  __asm__ volatile("div %0, %1, %2" : "=r"(q) : "r"(sa), "r"(zero));
  muldiv_out[5] = q;
  CHECK(7, q == -1);
  __asm__ volatile("rem %0, %1, %2" : "=r"(q) : "r"(sa), "r"(zero));
  muldiv_out[6] = q;
  CHECK(8, q == sa);
  __asm__ volatile("div %0, %1, %2" : "=r"(q) : "r"(most_negative), "r"(minus_one));
  muldiv_out[7] = q;
  CHECK(9, q == INT64_MIN);
  __asm__ volatile("rem %0, %1, %2" : "=r"(q) : "r"(most_negative), "r"(minus_one));
  muldiv_out[8] = q;
  CHECK(10, q == 0);
  __asm__ volatile("divuw %0, %1, %2" : "=r"(q) : "r"(ua), "r"(zero));
  muldiv_out[9] = q;
  CHECK(11, q == -1);
  __asm__ volatile("remw %0, %1, %2" : "=r"(q) : "r"(wa), "r"(zero));
  muldiv_out[10] = q;
  CHECK(12, q == -100000);

  return 0;
}
