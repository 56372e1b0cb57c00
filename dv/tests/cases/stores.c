// =============================================================================
// stores.c
// SB, SH, SW and SD at every aligned offset in a doubleword
// =============================================================================

#include "kun_test.h"

volatile uint64_t store_area[32];

int main(void) {
  volatile uint8_t *bytes = (volatile uint8_t *)store_area;

  // Bytes at offsets 0 to 7
  for (int offset = 0; offset < 8; offset++) {
    bytes[offset] = (uint8_t)(0x10 + offset);
  }
  CHECK(1, store_area[0] == 0x1716151413121110ULL);

  // Halfwords at 0, 2, 4 and 6
  volatile uint16_t *halves = (volatile uint16_t *)&store_area[1];
  for (int offset = 0; offset < 4; offset++) {
    halves[offset] = (uint16_t)(0xA000 + offset);
  }
  CHECK(2, store_area[1] == 0xA003A002A001A000ULL);

  // Words at 0 and 4
  volatile uint32_t *words = (volatile uint32_t *)&store_area[2];
  words[0] = 0xCAFEF00DU;
  words[1] = 0xDEADBEEFU;
  CHECK(3, store_area[2] == 0xDEADBEEFCAFEF00DULL);

  // Doubleword
  store_area[3] = 0x0102030405060708ULL;
  CHECK(4, store_area[3] == 0x0102030405060708ULL);

  // Narrow stores over a full doubleword, each size at each offset
  for (int offset = 0; offset < 8; offset++) {
    store_area[4 + offset] = ~0ULL;
    bytes[8 * (4 + offset) + offset] = 0;
    CHECK(5, store_area[4 + offset] == ~(0xFFULL << (8 * offset)));
  }
  for (int offset = 0; offset < 4; offset++) {
    store_area[12 + offset] = ~0ULL;
    ((volatile uint16_t *)&store_area[12 + offset])[offset] = 0x1234;
    CHECK(6, store_area[12 + offset] ==
                 (~(0xFFFFULL << (16 * offset)) | (0x1234ULL << (16 * offset))));
  }
  for (int offset = 0; offset < 2; offset++) {
    store_area[16 + offset] = 0;
    ((volatile uint32_t *)&store_area[16 + offset])[offset] = 0x89ABCDEFU;
    CHECK(7, store_area[16 + offset] == (0x89ABCDEFULL << (32 * offset)));
  }

  // Loads of each size and sign from the written data
  CHECK(8, *(volatile int8_t *)&bytes[7] == 0x17);
  CHECK(9, *(volatile int16_t *)&halves[3] == (int16_t)0xA003);
  CHECK(10, *(volatile int32_t *)&words[1] == (int32_t)0xDEADBEEF);

  // Floating-point stores and loads
  volatile double *doubles = (volatile double *)&store_area[20];
  volatile float *floats = (volatile float *)&store_area[21];
  doubles[0] = 1.5;
  floats[0] = 2.25f;
  floats[1] = -0.5f;
  CHECK(11, store_area[20] == 0x3FF8000000000000ULL);
  CHECK(12, store_area[21] == 0xBF00000040100000ULL);
  return 0;
}
