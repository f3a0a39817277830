// Strided sum over one array: total += a[i]
#include "prog.h"

#define AT(base, i) (*(ELEM *)((base) + (long)(i) * STRIDE))

static uint8_t array[COUNT * STRIDE] ALIGNED(64);

NOINLINE static int64_t sum(uint8_t *base, long count) {
  int64_t total = 0;
  for (long i = 0; i < count; i++)
    total += AT(base, i);
  return total;
}

int main(void) {
  int64_t expect = 0;
  for (long i = 0; i < COUNT; i++) {
    ELEM value = (ELEM)pattern(i);
    AT(array, i) = value;
    expect += value;
  }

  int64_t total = 0;
  for (int pass = 0; pass < PASSES; pass++) {
    BARRIER();
    total += sum(array, COUNT);
  }
  return total == expect * PASSES ? 0 : 1;
}
