# Prefetch stall: a strided loop, then a loop-invariant loop at one load a cycle
#include "vp_pf_stall.inc"
