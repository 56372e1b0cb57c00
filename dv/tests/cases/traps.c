// =============================================================================
// traps.c
// Synchronous exceptions from machine and user mode
// =============================================================================

#include "kun_test.h"

#define CAUSE_MISALIGNED_LOAD  4
#define CAUSE_LOAD_ACCESS      5
#define CAUSE_MISALIGNED_STORE 6
#define CAUSE_ILLEGAL          2
#define CAUSE_BREAKPOINT       3
#define CAUSE_USER_ECALL       8
#define CAUSE_MACHINE_ECALL    11

#define LOG_SIZE 16

volatile uint64_t trap_cause_log[LOG_SIZE];
volatile uint64_t trap_tval_log[LOG_SIZE];
volatile uint64_t trap_epc_log[LOG_SIZE];
volatile uint64_t trap_data[2] = {0x1122334455667788ULL, 0x99AABBCCDDEEFF00ULL};

// Log the trap and step over the faulting instruction. A user ecall also
// returns to machine mode.
uint64_t kun_trap(uint64_t cause, uint64_t epc, uint64_t tval) {
  uint64_t index = kun_trap_count;
  if (index < LOG_SIZE) {
    trap_cause_log[index] = cause;
    trap_tval_log[index] = tval;
    trap_epc_log[index] = epc;
  }
  kun_trap_count = index + 1;

  if (cause == CAUSE_USER_ECALL) {
    uint64_t mpp = 0x1800;
    __asm__ volatile("csrs mstatus, %0" : : "r"(mpp));
  }

  uint16_t low = *(volatile uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

static int expect(uint64_t index, uint64_t cause, uint64_t tval) {
  return kun_trap_count == index + 1 && trap_cause_log[index] == cause &&
         trap_tval_log[index] == tval;
}

int main(void) {
  uint64_t value = 0;

  // Environment call and breakpoint
  __asm__ volatile("ecall");
  CHECK(1, expect(0, CAUSE_MACHINE_ECALL, 0));
  __asm__ volatile("ebreak");
  CHECK(2, kun_trap_count == 2 && trap_cause_log[1] == CAUSE_BREAKPOINT);

  // Illegal instructions: write to a read-only CSR, then the all-zero parcel
  __asm__ volatile("csrw mhartid, %0" : : "r"(value));
  CHECK(3, kun_trap_count == 3 && trap_cause_log[2] == CAUSE_ILLEGAL);
  __asm__ volatile(".half 0");
  CHECK(4, expect(3, CAUSE_ILLEGAL, 0));

  // Load access fault outside every memory, destination left unchanged
  value = 0x5A5A;
  __asm__ volatile("ld %0, 0(%1)" : "+r"(value) : "r"(KUN_UNMAPPED) : "memory");
  CHECK(5, expect(4, CAUSE_LOAD_ACCESS, KUN_UNMAPPED));
  CHECK(6, value == 0x5A5A);
  __asm__ volatile("lw %0, 8(%1)" : "+r"(value) : "r"(KUN_UNMAPPED) : "memory");
  CHECK(7, expect(5, CAUSE_LOAD_ACCESS, KUN_UNMAPPED + 8));

  // Misaligned load and store
  uintptr_t odd = (uintptr_t)&trap_data[0] + 1;
  __asm__ volatile("lw %0, 0(%1)" : "+r"(value) : "r"(odd) : "memory");
  CHECK(8, expect(6, CAUSE_MISALIGNED_LOAD, odd));
  __asm__ volatile("sd %0, 0(%1)" : : "r"(value), "r"(odd) : "memory");
  CHECK(9, expect(7, CAUSE_MISALIGNED_STORE, odd));
  CHECK(10, trap_data[0] == 0x1122334455667788ULL);

  // User-mode ecall: open every address to user mode, drop to it and call back
  uint64_t pmp_all = ~0ULL >> 10;
  uint64_t pmp_cfg = 0x1F;
  __asm__ volatile("csrw pmpaddr0, %0" : : "r"(pmp_all));
  __asm__ volatile("csrw pmpcfg0, %0" : : "r"(pmp_cfg));
  __asm__ volatile(
      "li   t0, 0x1800\n"
      "csrc mstatus, t0\n"
      "la   t0, 1f\n"
      "csrw mepc, t0\n"
      "mret\n"
      "1:\n"
      "ecall\n"
      :
      :
      : "t0", "memory");
  CHECK(11, expect(8, CAUSE_USER_ECALL, 0));

  // Loads still work after the faults
  CHECK(12, trap_data[1] == 0x99AABBCCDDEEFF00ULL);
  return 0;
}
