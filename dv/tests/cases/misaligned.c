// Accesses at every byte offset across a line and a page boundary; those that
// cross a doubleword are compared with byte loads of the same bytes
#include "shadow.h"

#define PAGE 4096
#define SPAN 96
#define PASSES 2

static uint8_t area[2 * PAGE] ALIGNED(PAGE);

static uint64_t bytes_at(const uint8_t *p, unsigned size, int sign) {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++)
    value |= LOAD("lbu", p + i) << (8 * i);
  if (sign && size < 8) {
    unsigned shift = 64 - 8 * size;
    value = (uint64_t)((int64_t)(value << shift) >> shift);
  }
  return value;
}

int main(void) {
  uint8_t *base = area + PAGE - SPAN / 2;
  for (unsigned i = 0; i < SPAN; i++)
    STORE("sb", base + i, pattern(i));

  for (int pass = 0; pass < PASSES; pass++) {
    // loads
    for (unsigned offset = 0; offset + 8 <= SPAN; offset++) {
      uint8_t *p = base + offset;
      if (LOAD("ld", p) != bytes_at(p, 8, 0)) return 1;
      if (LOAD("lw", p) != bytes_at(p, 4, 1)) return 2;
      if (LOAD("lwu", p) != bytes_at(p, 4, 0)) return 3;
      if (LOAD("lh", p) != bytes_at(p, 2, 1)) return 4;
      if (LOAD("lhu", p) != bytes_at(p, 2, 0)) return 5;
    }

    // stores
    for (unsigned offset = 0; offset + 8 <= SPAN; offset++) {
      uint8_t *p = base + offset;
      uint64_t value = pattern(offset + SPAN * pass);
      STORE("sd", p, value);
      if (bytes_at(p, 8, 0) != value) return 6;
      STORE("sw", p + 1, ~value);
      if (bytes_at(p + 1, 4, 0) != (uint32_t)~value) return 7;
      STORE("sh", p + 3, value >> 7);
      if (bytes_at(p + 3, 2, 0) != (uint16_t)(value >> 7)) return 8;
    }
  }
  return 0;
}
