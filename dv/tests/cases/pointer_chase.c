// Linked list laid out in shuffled order, walked several times
#include "prog.h"

#define NODES 2048
#define PASSES 4

struct node {
  struct node *next;
  int64_t value;
  uint64_t pad[2];
};

static struct node nodes[NODES] ALIGNED(64);
static uint32_t order[NODES];

NOINLINE static int64_t walk(struct node *head, long *steps) {
  int64_t total = 0;
  long count = 0;
  for (struct node *n = head; n != 0; n = n->next) {
    total += n->value;
    count++;
  }
  *steps = count;
  return total;
}

int main(void) {
  // shuffle
  uint64_t seed = 12345;
  for (long i = 0; i < NODES; i++) order[i] = i;
  for (long i = NODES - 1; i > 0; i--) {
    long j = lcg_next(&seed) % (i + 1);
    uint32_t swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  }

  // link in shuffled order
  int64_t expect = 0;
  for (long i = 0; i < NODES; i++) {
    struct node *n = &nodes[order[i]];
    n->next = i + 1 < NODES ? &nodes[order[i + 1]] : 0;
    n->value = (int64_t)pattern(i);
    expect += n->value;
  }

  for (int pass = 0; pass < PASSES; pass++) {
    BARRIER();
    long steps;
    if (walk(&nodes[order[0]], &steps) != expect || steps != NODES)
      return 1;
  }
  return 0;
}
