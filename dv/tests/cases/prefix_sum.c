// In-place prefix sum a[i] += a[i-1]; each load of a[i-1] meets the store just before it
#include "prog.h"

#define COUNT 2048
#define PASSES 3

static int64_t array[COUNT] ALIGNED(64);

NOINLINE static void prefix(int64_t *a, long count) {
  for (long i = 1; i < count; i++) {
    int64_t previous;
    __asm__ volatile("ld %0, -8(%1)" : "=r"(previous) : "r"(&a[i]) : "memory");
    a[i] += previous;
  }
}

int main(void) {
  for (int pass = 0; pass < PASSES; pass++) {
    for (long i = 0; i < COUNT; i++)
      array[i] = (int64_t)pattern(i + pass);

    BARRIER();
    prefix(array, COUNT);
    BARRIER();

    int64_t total = 0;
    for (long i = 0; i < COUNT; i++) {
      total += (int64_t)pattern(i + pass);
      if (array[i] != total)
        return 1;
    }
  }
  return 0;
}
