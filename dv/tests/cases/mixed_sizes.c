// Random mix of every load and store size and sign over a small buffer
#include "shadow.h"

#define ITERATIONS 1500
#define BUFFER_BYTES 128

static uint8_t buffer[BUFFER_BYTES] ALIGNED(64);
static uint8_t shadow[BUFFER_BYTES];

int main(void) {
  uint64_t seed = 7;
  for (unsigned i = 0; i < BUFFER_BYTES; i += 8) {
    uint64_t value = pattern(i);
    STORE("sd", buffer + i, value);
    shadow_put(shadow, i, 8, value);
  }

  for (unsigned i = 0; i < ITERATIONS; i++) {
    uint64_t choice = lcg_next(&seed);
    unsigned op = choice % 11;
    unsigned size = op < 4 ? 1u << op : 1u << ((op - 4) >> 1);
    unsigned offset = ((choice >> 8) % (BUFFER_BYTES / size)) * size;
    uint8_t *p = buffer + offset;
    uint64_t value = pattern(choice);
    uint64_t loaded = 0;
    int sign = 0;

    switch (op) {
      case 0: STORE("sb", p, value); break;
      case 1: STORE("sh", p, value); break;
      case 2: STORE("sw", p, value); break;
      case 3: STORE("sd", p, value); break;
      case 4: loaded = LOAD("lb", p); sign = 1; break;
      case 5: loaded = LOAD("lbu", p); break;
      case 6: loaded = LOAD("lh", p); sign = 1; break;
      case 7: loaded = LOAD("lhu", p); break;
      case 8: loaded = LOAD("lw", p); sign = 1; break;
      case 9: loaded = LOAD("lwu", p); break;
      default: loaded = LOAD("ld", p); break;
    }

    if (op < 4)
      shadow_put(shadow, offset, size, value);
    else if (loaded != shadow_get(shadow, offset, size, sign))
      return 1;
  }
  return 0;
}
