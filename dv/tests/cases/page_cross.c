// Streams that cross 4 KiB pages: pairs across each boundary, one load per
// page over more pages than the DTLB holds, and unit-stride loads and stores
// through several boundaries
#include "prog.h"

#define PAGE 4096
#define PAGES 72
#define PASSES 3
#define STREAM_START (10 * PAGE + 2048)
#define STREAM_DWORDS 1536
#define STORE_START (40 * PAGE + 3072)
#define STORE_DWORDS 1024

static uint8_t buffer[PAGES * PAGE] ALIGNED(PAGE);

#define DW(offset) (*(int64_t *)(buffer + (offset)))
#define VALUE(offset) ((int64_t)pattern((offset) / 8))

// Pairs across boundaries
NOINLINE static int64_t boundary_pairs(uint8_t *base) {
  int64_t total = 0;
  for (long p = 1; p < PAGES; p++)
    total += *(int64_t *)(base + p * PAGE - 8) + *(int64_t *)(base + p * PAGE);
  return total;
}

// One load per page, offset rotating
NOINLINE static int64_t page_walk(uint8_t *base) {
  int64_t total = 0;
  for (long p = 0; p < PAGES - 1; p++)
    total += *(int64_t *)(base + p * (PAGE + 8));
  return total;
}

NOINLINE static int64_t unit_stream(int64_t *start, long count) {
  int64_t total = 0;
  for (long i = 0; i < count; i++)
    total += start[i];
  return total;
}

NOINLINE static void store_stream(int64_t *start, long count, long first) {
  for (long i = 0; i < count; i++)
    start[i] = (int64_t)pattern(first + i);
}

int main(void) {
  int64_t expect_pairs = 0, expect_walk = 0, expect_stream = 0, expect_store = 0;

  for (long p = 1; p < PAGES; p++) {
    DW(p * PAGE - 8) = VALUE(p * PAGE - 8);
    DW(p * PAGE) = VALUE(p * PAGE);
    expect_pairs += VALUE(p * PAGE - 8) + VALUE(p * PAGE);
  }
  for (long p = 0; p < PAGES - 1; p++) {
    DW(p * (PAGE + 8)) = VALUE(p * (PAGE + 8));
    expect_walk += VALUE(p * (PAGE + 8));
  }
  for (long i = 0; i < STREAM_DWORDS; i++) {
    DW(STREAM_START + 8 * i) = VALUE(STREAM_START + 8 * i);
    expect_stream += VALUE(STREAM_START + 8 * i);
  }
  for (long i = 0; i < STORE_DWORDS; i++)
    expect_store += VALUE(STORE_START + 8 * i);

  for (int pass = 0; pass < PASSES; pass++) {
    BARRIER();
    if (boundary_pairs(buffer) != expect_pairs)
      return 1;
    if (page_walk(buffer) != expect_walk)
      return 2;
  }

  BARRIER();
  if (unit_stream((int64_t *)(buffer + STREAM_START), STREAM_DWORDS) != expect_stream)
    return 3;

  store_stream((int64_t *)(buffer + STORE_START), STORE_DWORDS, STORE_START / 8);
  BARRIER();
  if (unit_stream((int64_t *)(buffer + STORE_START), STORE_DWORDS) != expect_store)
    return 4;
  return 0;
}
