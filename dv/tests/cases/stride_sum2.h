// Strided sum over two arrays: total += a[i] + b[i]
#include "prog.h"

#define AT(base, i) (*(ELEM *)((base) + (long)(i) * STRIDE))

static uint8_t first[COUNT * STRIDE] ALIGNED(64);
static uint8_t second[COUNT * STRIDE] ALIGNED(64);

NOINLINE static int64_t sum2(uint8_t *a, uint8_t *b, long count) {
  int64_t total = 0;
  for (long i = 0; i < count; i++)
    total += AT(a, i) + AT(b, i);
  return total;
}

int main(void) {
  int64_t expect = 0;
  for (long i = 0; i < COUNT; i++) {
    ELEM a = (ELEM)pattern(i);
    ELEM b = (ELEM)pattern(i + COUNT);
    AT(first, i) = a;
    AT(second, i) = b;
    expect += a + b;
  }

  int64_t total = 0;
  for (int pass = 0; pass < PASSES; pass++) {
    BARRIER();
    total += sum2(first, second, COUNT);
  }
  return total == expect * PASSES ? 0 : 1;
}
