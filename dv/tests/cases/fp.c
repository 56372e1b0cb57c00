// =============================================================================
// fp.c
// Single and double precision arithmetic, rounding modes and flags
// =============================================================================

#include "kun_test.h"

#define FLAG_NX 0x01
#define FLAG_UF 0x02
#define FLAG_OF 0x04
#define FLAG_DZ 0x08
#define FLAG_NV 0x10

volatile double fp_double_out[16];
volatile float fp_single_out[16];
volatile uint64_t fp_flags_out[16];

static inline uint64_t read_flags(void) {
  uint64_t flags;
  __asm__ volatile("frflags %0" : "=r"(flags));
  return flags;
}

static inline void clear_flags(void) {
  __asm__ volatile("fsflags zero");
}

static inline void set_round(uint64_t mode) {
  __asm__ volatile("fsrm %0" : : "r"(mode));
}

int main(void) {
  volatile double one = 1.0;
  volatile double three = 3.0;
  volatile double zero = 0.0;
  volatile double minus_four = -4.0;
  volatile float f_two = 2.0f;
  volatile float f_ten = 10.0f;
  volatile float f_huge = 3.0e38f;

  // Double: exact and inexact results
  clear_flags();
  fp_double_out[0] = one + three;
  CHECK(1, read_flags() == 0);
  fp_double_out[1] = one / three;
  CHECK(2, read_flags() == FLAG_NX);

  // Divide by zero and invalid
  clear_flags();
  fp_double_out[2] = one / zero;
  CHECK(3, read_flags() == FLAG_DZ);
  clear_flags();
  double root;
  __asm__ volatile("fsqrt.d %0, %1" : "=f"(root) : "f"(minus_four));
  fp_double_out[3] = root;
  CHECK(4, read_flags() == FLAG_NV);

  // Single: overflow and sqrt
  clear_flags();
  fp_single_out[0] = f_huge * f_ten;
  CHECK(5, read_flags() == (FLAG_OF | FLAG_NX));
  float f_root;
  __asm__ volatile("fsqrt.s %0, %1" : "=f"(f_root) : "f"(f_two));
  fp_single_out[1] = f_root;
  fp_flags_out[0] = read_flags();

  // Fused multiply-add, min, max, class and compares
  double fused;
  __asm__ volatile("fmadd.d %0, %1, %2, %3" : "=f"(fused) : "f"(three), "f"(three), "f"(minus_four));
  fp_double_out[4] = fused;
  CHECK(6, fused == 5.0);
  fp_double_out[5] = __builtin_fmin(three, minus_four);
  fp_double_out[6] = __builtin_fmax(three, minus_four);
  uint64_t cls;
  __asm__ volatile("fclass.d %0, %1" : "=r"(cls) : "f"(minus_four));
  fp_flags_out[1] = cls;
  CHECK(7, cls == 0x2);
  CHECK(8, (three > one) && !(three < one) && (minus_four <= zero));

  // Conversions in each rounding mode
  volatile double half_up = 2.5;
  static const uint64_t modes[5] = {0, 1, 2, 3, 4};
  static const int64_t expected[5] = {2, 2, 2, 3, 3};
  for (int i = 0; i < 5; i++) {
    int64_t converted;
    set_round(modes[i]);
    __asm__ volatile("fcvt.l.d %0, %1, dyn" : "=r"(converted) : "f"(half_up));
    fp_flags_out[2 + i] = converted;
    CHECK(9 + i, converted == expected[i]);
  }
  set_round(0);

  // Single and double together
  float narrowed = (float)fp_double_out[1];
  fp_single_out[2] = narrowed;
  double widened = (double)f_root * 2.0;
  fp_double_out[7] = widened;
  int32_t wconv = (int32_t)f_ten;
  CHECK(14, wconv == 10);
  uint64_t bits;
  __asm__ volatile("fmv.x.d %0, %1" : "=r"(bits) : "f"(three));
  CHECK(15, bits == 0x4008000000000000ULL);

  // fcsr as a whole
  clear_flags();
  uint64_t fcsr;
  __asm__ volatile("fscsr %0, %1" : "=r"(fcsr) : "r"(0x45UL));
  __asm__ volatile("frcsr %0" : "=r"(fcsr));
  fp_flags_out[8] = fcsr;
  CHECK(16, fcsr == 0x45);
  __asm__ volatile("fscsr zero");

  return 0;
}
