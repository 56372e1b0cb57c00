// =============================================================================
// lock.c
// Spin lock taken and released with AMOs around a shared counter
// =============================================================================

#include "kun_test.h"

#define ROUNDS 200

volatile uint32_t lock_word;
volatile uint64_t shared_counter;
volatile uint64_t ticket;
volatile uint64_t lock_history[ROUNDS];

static void lock_take(volatile uint32_t *lock) {
  uint32_t busy;
  do {
    __asm__ volatile("amoswap.w.aq %0, %2, (%1)" : "=r"(busy) : "r"(lock), "r"(1) : "memory");
  } while (busy);
}

static void lock_give(volatile uint32_t *lock) {
  __asm__ volatile("amoswap.w.rl zero, zero, (%0)" : : "r"(lock) : "memory");
}

int main(void) {
  for (int i = 0; i < ROUNDS; i++) {
    lock_take(&lock_word);
    shared_counter = shared_counter + 3;
    lock_history[i] = shared_counter;
    lock_give(&lock_word);

    uint64_t mine;
    __asm__ volatile("amoadd.d %0, %2, (%1)" : "=r"(mine) : "r"(&ticket), "r"(1UL) : "memory");
    CHECK(1, mine == (uint64_t)i);
  }
  CHECK(2, shared_counter == 3 * ROUNDS);
  CHECK(3, lock_word == 0);
  CHECK(4, lock_history[ROUNDS - 1] == 3 * ROUNDS);
  return 0;
}
