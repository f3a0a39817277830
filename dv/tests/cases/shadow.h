// Byte shadow of a small buffer, for expected values of mixed accesses
#ifndef SHADOW_H
#define SHADOW_H

#include "prog.h"

static inline void shadow_put(uint8_t *shadow, unsigned offset, unsigned size, uint64_t value) {
  for (unsigned i = 0; i < size; i++)
    shadow[offset + i] = (uint8_t)(value >> (8 * i));
}

static inline uint64_t shadow_get(const uint8_t *shadow, unsigned offset, unsigned size, int sign) {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++)
    value |= (uint64_t)shadow[offset + i] << (8 * i);
  if (sign && size < 8) {
    unsigned shift = 64 - 8 * size;
    value = (uint64_t)((int64_t)(value << shift) >> shift);
  }
  return value;
}

// One access of the named instruction at p
#define LOAD(insn, p)                                                              \
  ({                                                                               \
    uint64_t loaded_;                                                              \
    __asm__ volatile(insn " %0, 0(%1)" : "=r"(loaded_) : "r"(p) : "memory");      \
    loaded_;                                                                       \
  })
#define STORE(insn, p, v) __asm__ volatile(insn " %0, 0(%1)" ::"r"(v), "r"(p) : "memory")

#endif
