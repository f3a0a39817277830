# The pattern of ss_once run past the periodic clear of the store-set table at 2^20 cycles, with a
# slow ALU (--alu-latency 90), so that the load violates once more after the clear

#define ITERATIONS 1000
#include "ss_once.S"
