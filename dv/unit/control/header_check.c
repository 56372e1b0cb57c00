// =============================================================================
// header_check.c
// Compiles the register header and prints its computed offsets
// =============================================================================

#include <stdio.h>

#include "kun_dcls_regs.h"

int main(void) {
  unsigned n;

  for (n = 0u; n < KUN_NUM_DEV_RANGES; n++) {
    printf("DEV%u_BASE_LO %u\n", n, KUN_DEV_BASE_LO_OFFSET(n));
    printf("DEV%u_BASE_HI %u\n", n, KUN_DEV_BASE_HI_OFFSET(n));
    printf("DEV%u_LIMIT_LO %u\n", n, KUN_DEV_LIMIT_LO_OFFSET(n));
    printf("DEV%u_LIMIT_HI %u\n", n, KUN_DEV_LIMIT_HI_OFFSET(n));
  }
  for (n = 0u; n < KUN_NUM_STALL; n++) {
    printf("CNT_STALL%u %u\n", n, KUN_CNT_STALL_OFFSET(n));
  }
  for (n = 0u; n < KUN_NUM_SLOTS; n++) {
    printf("CNT_BANK%u %u\n", n, KUN_CNT_BANK_OFFSET(n));
  }
  printf("ID %u\n", KUN_ID_OFFSET);
  printf("STATUS %u\n", KUN_STATUS_OFFSET);
  printf("BANK_STATE %u\n", KUN_BANK_STATE_OFFSET);
  printf("BANK_STATE_SLOT_MASK7 %u\n", KUN_BANK_STATE_SLOT_MASK(7u));
  return 0;
}
