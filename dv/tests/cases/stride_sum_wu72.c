// Unsigned words, 72-byte stride
#define ELEM uint32_t
#define STRIDE 72
#define COUNT 512
#define PASSES 8
#include "stride_sum.h"
