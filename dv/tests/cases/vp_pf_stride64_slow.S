# The stride-64 loop of vp_pf_stride64 at one instance in two cycles
#define SLOW
#include "vp_pf_stride64.inc"
