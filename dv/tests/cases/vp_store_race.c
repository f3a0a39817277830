// Strided loads of a[i] while the loop stores to a[i + ahead], so stores commit to the
// addresses of later instances around the time those are predicted
#include "prog.h"

#define COUNT 1024
#define MAX_AHEAD 48

static int64_t array[COUNT + MAX_AHEAD] ALIGNED(64);
static int64_t shadow[COUNT + MAX_AHEAD];

NOINLINE static int64_t walk(int64_t *a, long count, long ahead) {
  int64_t total = 0;
  for (long i = 0; i < count; i++) {
    int64_t value;
    __asm__ volatile("ld %0, 0(%1)" : "=r"(value) : "r"(&a[i]) : "memory");
    total += value;
    a[i + ahead] = value ^ i;
  }
  return total;
}

int main(void) {
  static const long aheads[] = {2, 6, 12, 20, 32, 48};
  for (unsigned pass = 0; pass < sizeof aheads / sizeof aheads[0]; pass++) {
    long ahead = aheads[pass];
    for (long i = 0; i < COUNT + MAX_AHEAD; i++) array[i] = shadow[i] = (int64_t)pattern(i + pass);

    BARRIER();
    int64_t total = walk(array, COUNT, ahead);
    BARRIER();

    int64_t expect = 0;
    for (long i = 0; i < COUNT; i++) {
      expect += shadow[i];
      shadow[i + ahead] = shadow[i] ^ i;
    }
    if (total != expect) return 1;
    for (long i = 0; i < COUNT + MAX_AHEAD; i++)
      if (array[i] != shadow[i]) return 2;
  }
  return 0;
}
