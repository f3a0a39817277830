// Strided scale: a[i] = b[i] * SCALE
#include "prog.h"

#define AT(base, i) (*(ELEM *)((base) + (long)(i) * STRIDE))
#define SCALE 7

static uint8_t source[COUNT * STRIDE] ALIGNED(64);
static uint8_t dest[COUNT * STRIDE] ALIGNED(64);

NOINLINE static void scale(uint8_t *a, uint8_t *b, long count) {
  for (long i = 0; i < count; i++)
    AT(a, i) = (ELEM)(AT(b, i) * SCALE);
}

int main(void) {
  for (long i = 0; i < COUNT; i++)
    AT(source, i) = (ELEM)pattern(i);

  for (int pass = 0; pass < PASSES; pass++) {
    BARRIER();
    scale(dest, source, COUNT);
  }

  BARRIER();
  for (long i = 0; i < COUNT; i++)
    if (AT(dest, i) != (ELEM)((ELEM)pattern(i) * SCALE))
      return 1;
  return 0;
}
