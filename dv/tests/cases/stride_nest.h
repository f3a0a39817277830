// Nested strided sum: out[o] = sum over i of a[o * OUTER_STEP + i * STRIDE]
#include "prog.h"

#define SPAN ((OUTER_COUNT - 1) * OUTER_STEP + (INNER_COUNT - 1) * STRIDE + 8)
#define AT(base, o, i) \
  (*(ELEM *)((base) + (long)(o) * OUTER_STEP + (long)(i) * STRIDE))

static uint8_t array[SPAN] ALIGNED(64);
static int64_t out[OUTER_COUNT];
static int64_t expect[OUTER_COUNT];

NOINLINE static void nest(uint8_t *base, int64_t *result) {
  for (long o = 0; o < OUTER_COUNT; o++) {
    int64_t total = 0;
    for (long i = 0; i < INNER_COUNT; i++)
      total += AT(base, o, i);
    result[o] = total;
  }
}

int main(void) {
  for (long o = 0; o < OUTER_COUNT; o++) {
    int64_t total = 0;
    for (long i = 0; i < INNER_COUNT; i++) {
      ELEM value = (ELEM)pattern(o * INNER_COUNT + i);
      AT(array, o, i) = value;
      total += value;
    }
    expect[o] = total;
  }

  for (int pass = 0; pass < PASSES; pass++) {
    BARRIER();
    nest(array, out);
  }

  BARRIER();
  for (long o = 0; o < OUTER_COUNT; o++)
    if (out[o] != expect[o])
      return 1;
  return 0;
}
