// =============================================================================
// kun_test.h
// Shared declarations for the test programs
// =============================================================================

#ifndef KUN_TEST_H
#define KUN_TEST_H

#include <stddef.h>
#include <stdint.h>

// -----------------------------------------------------------------------------
// Memory map
// -----------------------------------------------------------------------------

#define KUN_RAM_BASE     0x80000000UL
#define KUN_RAM_SIZE     0x00100000UL
#define KUN_DEVICE_BASE  0x10000000UL
#define KUN_DEVICE_SIZE  0x00001000UL

// Answers with an access error on the testbench bus and faults in Spike
#define KUN_UNMAPPED     0x40000000UL

// -----------------------------------------------------------------------------
// Start-up code and library
// -----------------------------------------------------------------------------

extern volatile uint64_t kun_result;
extern volatile uint64_t kun_trap_count;

void *memcpy(void *dest, const void *src, size_t n);
void *memset(void *dest, int value, size_t n);
int memcmp(const void *a, const void *b, size_t n);

// -----------------------------------------------------------------------------
// Checks
// -----------------------------------------------------------------------------

// main returns the number of the first failed check, or 0 on a pass
#define CHECK(number, cond)  \
  do {                       \
    if (!(cond)) {           \
      return (number);       \
    }                        \
  } while (0)

#define READ_CSR(name)                                 \
  ({                                                   \
    uint64_t value_;                                   \
    __asm__ volatile("csrr %0, " #name : "=r"(value_)); \
    value_;                                            \
  })

#define WRITE_CSR(name, value) __asm__ volatile("csrw " #name ", %0" : : "r"(value))

#endif
