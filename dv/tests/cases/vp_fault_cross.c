// One strided load whose address leaves the stride now and then: to a zero page that this load
// touches first, which faults when the test maps it invalid, or across a line, which raises
// address-misaligned. Both instances come after confident ones, so they are predicted
#include "prog.h"

#define COUNT 2048
#define PERIOD 97
#define FAR_PAGES 10

static int64_t array[COUNT] ALIGNED(64);
static uint8_t far[FAR_PAGES * 4096] ALIGNED(4096);

NOINLINE static int64_t walk(const int64_t *a, long count) {
  int64_t total = 0;
  for (long i = 0; i < count; i++) {
    const uint8_t *address = (const uint8_t *)&a[i];
    long k = i / PERIOD;
    if (i % PERIOD == PERIOD - 1)
      address = (k & 1) ? &far[(k / 2 % FAR_PAGES) * 4096 + 8 * (k % 16)] : (const uint8_t *)&a[i] + 60;
    int64_t value;
    __asm__ volatile("ld %0, 0(%1)" : "=r"(value) : "r"(address) : "memory");
    total += value;
  }
  return total;
}

int main(void) {
  for (long i = 0; i < COUNT; i++) array[i] = (int64_t)pattern(i);

  BARRIER();
  int64_t total = walk(array, COUNT);
  BARRIER();

  int64_t expect = 0;
  for (long i = 0; i < COUNT; i++) {
    const uint8_t *address = (const uint8_t *)&array[i];
    long k = i / PERIOD;
    if (i % PERIOD == PERIOD - 1)
      address = (k & 1) ? &far[(k / 2 % FAR_PAGES) * 4096 + 8 * (k % 16)] : (const uint8_t *)&array[i] + 60;
    int64_t value = 0;
    for (int b = 7; b >= 0; b--) value = (value << 8) | address[b];
    expect += value;
  }
  return total == expect ? 0 : 1;
}
