// =============================================================================
// atomics.c
// AMO operations and LR/SC in word and doubleword forms
// =============================================================================

#include "kun_test.h"

volatile uint64_t amo_d[12];
volatile uint32_t amo_w[12];
volatile uint64_t amo_old[24];

#define AMO_D(op, slot, operand)                                                   \
  __asm__ volatile(#op ".d %0, %2, (%1)" : "=r"(amo_old[slot])                    \
                   : "r"(&amo_d[slot]), "r"((uint64_t)(operand)) : "memory")

#define AMO_W(op, slot, operand)                                                   \
  __asm__ volatile(#op ".w %0, %2, (%1)" : "=r"(amo_old[12 + slot])               \
                   : "r"(&amo_w[slot]), "r"((uint64_t)(operand)) : "memory")

int main(void) {
  for (int i = 0; i < 12; i++) {
    amo_d[i] = 0x8000000000000010ULL + i;
    amo_w[i] = 0x80000010U + i;
  }

  // Doubleword AMOs
  AMO_D(amoswap, 0, 0x1111);
  AMO_D(amoadd, 1, 5);
  AMO_D(amoxor, 2, 0xFF);
  AMO_D(amoand, 3, 0xF0);
  AMO_D(amoor, 4, 0x0F00);
  AMO_D(amomin, 5, 7);
  AMO_D(amomax, 6, 7);
  AMO_D(amominu, 7, 7);
  AMO_D(amomaxu, 8, 7);
  CHECK(1, amo_d[0] == 0x1111 && amo_old[0] == 0x8000000000000010ULL);
  CHECK(2, amo_d[1] == 0x8000000000000016ULL);
  CHECK(3, amo_d[5] == 0x8000000000000015ULL);
  CHECK(4, amo_d[6] == 7);
  CHECK(5, amo_d[7] == 7);
  CHECK(6, amo_d[8] == 0x8000000000000018ULL);

  // Word AMOs, old values sign-extended
  AMO_W(amoswap, 0, 0x2222);
  AMO_W(amoadd, 1, -1);
  AMO_W(amoxor, 2, 0xFFFFFFFF);
  AMO_W(amoand, 3, 0xF0);
  AMO_W(amoor, 4, 0x0F00);
  AMO_W(amomin, 5, 7);
  AMO_W(amomax, 6, 7);
  AMO_W(amominu, 7, 7);
  AMO_W(amomaxu, 8, 7);
  CHECK(7, amo_w[0] == 0x2222 && amo_old[12] == 0xFFFFFFFF80000010ULL);
  CHECK(8, amo_w[1] == 0x80000010U);
  CHECK(9, amo_w[5] == 0x80000015U);
  CHECK(10, amo_w[6] == 7);

  // Ordering bits
  uint64_t old;
  __asm__ volatile("amoadd.d.aq %0, %2, (%1)" : "=r"(old) : "r"(&amo_d[9]), "r"(1UL) : "memory");
  __asm__ volatile("amoadd.d.rl %0, %2, (%1)" : "=r"(old) : "r"(&amo_d[9]), "r"(1UL) : "memory");
  __asm__ volatile("amoadd.w.aqrl %0, %2, (%1)" : "=r"(old) : "r"(&amo_w[9]), "r"(1UL) : "memory");
  CHECK(11, amo_d[9] == 0x8000000000000019ULL + 2);

  // LR/SC success on both sizes
  uint64_t loaded;
  uint64_t failed;
  __asm__ volatile(
      "lr.d %0, (%2)\n"
      "addi %0, %0, 1\n"
      "sc.d %1, %0, (%2)\n"
      : "=&r"(loaded), "=&r"(failed) : "r"(&amo_d[10]) : "memory");
  CHECK(12, failed == 0 && amo_d[10] == 0x800000000000001BULL);
  __asm__ volatile(
      "lr.w.aq %0, (%2)\n"
      "addi %0, %0, 2\n"
      "sc.w.rl %1, %0, (%2)\n"
      : "=&r"(loaded), "=&r"(failed) : "r"(&amo_w[10]) : "memory");
  CHECK(13, failed == 0 && amo_w[10] == 0x8000001CU);

  // SC without a reservation fails and leaves memory alone
  __asm__ volatile("sc.d %0, %2, (%1)" : "=r"(failed) : "r"(&amo_d[11]), "r"(0x77UL) : "memory");
  CHECK(14, failed != 0 && amo_d[11] == 0x800000000000001BULL);
  __asm__ volatile("sc.w %0, %2, (%1)" : "=r"(failed) : "r"(&amo_w[11]), "r"(0x77UL) : "memory");
  CHECK(15, failed != 0 && amo_w[11] == 0x8000001BU);

  // LR/SC increment loop
  for (int i = 0; i < 16; i++) {
    __asm__ volatile(
        "1: lr.d %0, (%2)\n"
        "addi %0, %0, 3\n"
        "sc.d %1, %0, (%2)\n"
        "bnez %1, 1b\n"
        : "=&r"(loaded), "=&r"(failed) : "r"(&amo_d[11]) : "memory");
  }
  CHECK(16, amo_d[11] == 0x800000000000001BULL + 48);
  return 0;
}
