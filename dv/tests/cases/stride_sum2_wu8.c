// Two arrays of unsigned words, 8-byte stride
#define ELEM uint32_t
#define STRIDE 8
#define COUNT 2048
#define PASSES 4
#include "stride_sum2.h"
