# The loop-invariant loop of vp_pf_stall without the strided loop before it
#define INVARIANT_ONLY
#include "vp_pf_stall.inc"
