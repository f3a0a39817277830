// A loop-invariant load whose doubleword the loop writes now and then, a byte or a word at a time
#include "prog.h"

#define ROUNDS 3000
#define STORE_PERIOD 24

static int64_t cells[8] ALIGNED(64);

NOINLINE static int64_t spin(int64_t *cell, long rounds) {
  int64_t total = 0;
  for (long i = 0; i < rounds; i++) {
    int64_t value;
    __asm__ volatile("ld %0, 0(%1)" : "=r"(value) : "r"(cell) : "memory");
    total += value;
    if (i % STORE_PERIOD == STORE_PERIOD - 1) {
      if (i & 1) ((volatile uint8_t *)cell)[i & 7] = (uint8_t)i;
      else ((volatile uint32_t *)cell)[(i >> 1) & 1] = (uint32_t)pattern(i);
    }
  }
  return total;
}

int main(void) {
  cells[3] = (int64_t)pattern(3);
  int64_t shadow = cells[3];
  int64_t expect = 0;
  for (long i = 0; i < ROUNDS; i++) {
    expect += shadow;
    if (i % STORE_PERIOD == STORE_PERIOD - 1) {
      if (i & 1) ((uint8_t *)&shadow)[i & 7] = (uint8_t)i;
      else ((uint32_t *)&shadow)[(i >> 1) & 1] = (uint32_t)pattern(i);
    }
  }
  BARRIER();
  return spin(&cells[3], ROUNDS) == expect && cells[3] == shadow ? 0 : 1;
}
