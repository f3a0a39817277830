// Strided loads whose prefetched doublewords are rewritten by stores, AMOs and SCs
#include "prog.h"

#define COUNT 1024
#define PASSES 4
// Stores run AHEAD elements in front of the load, past the instances in flight and inside the
// prefetch reach, so they mostly land on value-table entries that no load has read yet
#define AHEAD 12
// Value-table sets are PA[6:3], so an element SET_STEP further on shares the set
#define SET_STEP 16

static int64_t array[COUNT + AHEAD + 3 * SET_STEP] ALIGNED(128);

static inline void amo_add(int64_t *target, int64_t value) {
  int64_t old;
  __asm__ volatile("amoadd.d %0, %2, (%1)" : "=r"(old) : "r"(target), "r"(value) : "memory");
}

static inline void sc_add(int64_t *target, int64_t value) {
  int64_t old, failed;
  do {
    __asm__ volatile(
        "lr.d %0, (%2)\n\t"
        "add %0, %0, %3\n\t"
        "sc.d %1, %0, (%2)"
        : "=&r"(old), "=&r"(failed)
        : "r"(target), "r"(value)
        : "memory");
  } while (failed);
}

// With atomic clear the same sequence runs on a private copy with plain arithmetic, to check the
// result
NOINLINE static int64_t pass(int64_t *base, long count, int64_t salt, int atomic) {
  int64_t total = 0;
  for (long i = 0; i < count; i++) {
    total += base[i];
    base[i + AHEAD] = (int64_t)pattern(i) ^ salt;
    base[i + AHEAD + SET_STEP] += salt;

    // An atomic right after the plain stores and another store right after it
    if ((i & 7) == 3) {
      if (atomic) amo_add(&base[i + AHEAD + 2 * SET_STEP], salt);
      else base[i + AHEAD + 2 * SET_STEP] += salt;
      base[i + AHEAD + 1] = total;
    }
    if ((i & 31) == 17) {
      if (atomic) sc_add(&base[i + AHEAD + 3 * SET_STEP], i);
      else base[i + AHEAD + 3 * SET_STEP] += i;
      base[i + AHEAD + 2] = salt;
    }
  }
  return total;
}

static int64_t shadow[COUNT + AHEAD + 3 * SET_STEP];

int main(void) {
  long size = COUNT + AHEAD + 3 * SET_STEP;
  for (long i = 0; i < size; i++) array[i] = shadow[i] = (int64_t)pattern(i + 7);

  int64_t total = 0;
  int64_t expect = 0;
  for (int round = 0; round < PASSES; round++) {
    int64_t salt = (int64_t)pattern(1000 + round);
    BARRIER();
    total += pass(array, COUNT, salt, 1);
    expect += pass(shadow, COUNT, salt, 0);
  }
  for (long i = 0; i < size; i++)
    if (array[i] != shadow[i]) return 2;
  return total == expect ? 0 : 1;
}
