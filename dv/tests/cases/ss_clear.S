# The pattern of ss_once, long enough to run past a periodic clear of the store-set table, so that
# the load violates once more after the clear

#define ITERATIONS 1000
#include "ss_once.S"
