# Stride-64 loop at one instance a cycle: every load reads bank 0 of a new set
#include "vp_pf_stride64.inc"
