// =============================================================================
// device.c
// Loads and stores of every size to the device range
// =============================================================================

#include "kun_test.h"

#define DEV8(offset)  (*(volatile uint8_t *)(KUN_DEVICE_BASE + (offset)))
#define DEV16(offset) (*(volatile uint16_t *)(KUN_DEVICE_BASE + (offset)))
#define DEV32(offset) (*(volatile uint32_t *)(KUN_DEVICE_BASE + (offset)))
#define DEV64(offset) (*(volatile uint64_t *)(KUN_DEVICE_BASE + (offset)))

volatile uint64_t device_out[16];

int main(void) {
  // Doubleword registers
  DEV64(0x000) = 0x0123456789ABCDEFULL;
  DEV64(0x008) = 0xFEDCBA9876543210ULL;
  CHECK(1, DEV64(0x000) == 0x0123456789ABCDEFULL);
  CHECK(2, DEV64(0x008) == 0xFEDCBA9876543210ULL);

  // Narrow accesses into one doubleword, then read it whole
  DEV8(0x010) = 0x11;
  DEV8(0x011) = 0x22;
  DEV16(0x012) = 0x4433;
  DEV32(0x014) = 0x88776655;
  device_out[0] = DEV64(0x010);
  CHECK(3, device_out[0] == 0x8877665544332211ULL);
  CHECK(4, DEV8(0x013) == 0x44);
  CHECK(5, DEV16(0x016) == 0x8877);
  CHECK(6, DEV32(0x010) == 0x44332211);

  // Signed narrow loads
  device_out[1] = (uint64_t)(int64_t)*(volatile int8_t *)(KUN_DEVICE_BASE + 0x017);
  device_out[2] = (uint64_t)(int64_t)*(volatile int32_t *)(KUN_DEVICE_BASE + 0x014);
  CHECK(7, device_out[1] == 0xFFFFFFFFFFFFFF88ULL);
  CHECK(8, device_out[2] == 0xFFFFFFFF88776655ULL);

  // Count-down register polled through the device
  DEV32(0x100) = 20;
  uint32_t polls = 0;
  while (DEV32(0x100) != 0) {
    DEV32(0x100) = DEV32(0x100) - 1;
    polls++;
  }
  device_out[3] = polls;
  CHECK(9, polls == 20);

  // Mailbox: data block written from RAM, then read back and summed
  for (int i = 0; i < 32; i++) {
    DEV64(0x200 + 8 * i) = (uint64_t)i * 0x0101010101010101ULL;
  }
  uint64_t sum = 0;
  for (int i = 0; i < 32; i++) {
    sum += DEV64(0x200 + 8 * i);
  }
  device_out[4] = sum;
  CHECK(10, sum == 496ULL * 0x0101010101010101ULL);

  // Last word of the range
  DEV64(KUN_DEVICE_SIZE - 8) = 0xA5A5A5A5A5A5A5A5ULL;
  CHECK(11, DEV64(KUN_DEVICE_SIZE - 8) == 0xA5A5A5A5A5A5A5A5ULL);
  return 0;
}
