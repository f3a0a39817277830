// A strided load made confident in one address space, then, after each switch of satp or of the
// privilege at a marker, the same array rewritten and read again through its new mapping
#include "prog.h"

#define COUNT 512
#define PASSES 3

static int64_t array[COUNT] ALIGNED(64);

NOINLINE static int64_t sum(const int64_t *a, long count) {
  int64_t total = 0;
  for (long i = 0; i < count; i++) {
    int64_t value;
    __asm__ volatile("ld %0, 0(%1)" : "=r"(value) : "r"(&a[i]) : "memory");
    total += value;
  }
  return total;
}

// The harness switches once the load at the marker has committed and the fence holds dispatch
#define MARKER(name)                                                                       \
  do {                                                                                     \
    int64_t ignored;                                                                       \
    __asm__ volatile(".globl " #name "\n" #name ":\n ld %0, 0(%1)\n fence rw, rw"          \
                     : "=r"(ignored)                                                       \
                     : "r"(array)                                                          \
                     : "memory");                                                          \
  } while (0)

static int64_t phase(int64_t step) {
  int64_t expect = 0;
  for (long i = 0; i < COUNT; i++) {
    array[i] += step;
    expect += array[i];
  }
  BARRIER();
  int64_t total = 0;
  for (int pass = 0; pass < PASSES; pass++) total += sum(array, COUNT);
  return total - expect * PASSES;
}

int main(void) {
  for (long i = 0; i < COUNT; i++) array[i] = (int64_t)pattern(i);
  int64_t error = phase(0);
  MARKER(vp_switch_satp);
  error |= phase(1);
  MARKER(vp_switch_priv);
  error |= phase(2);
  return error != 0;
}
