// Shared helpers for the C test programs
#ifndef PROG_H
#define PROG_H

#include <stdint.h>

#define NOINLINE __attribute__((noinline))
#define ALIGNED(n) __attribute__((aligned(n)))

// Keeps the compiler from carrying values in registers across a point
#define BARRIER() __asm__ volatile("" ::: "memory")

// Pattern value of element i, with sign bits set in about half the elements
static inline uint64_t pattern(uint64_t i) {
  uint64_t x = (i + 1) * 0x9E3779B97F4A7C15ull;
  return x ^ (x >> 29);
}

// Small LCG for shuffles
static inline uint64_t lcg_next(uint64_t *state) {
  *state = *state * 6364136223846793005ull + 1442695040888963407ull;
  return *state >> 33;
}

int main(void);

#endif
