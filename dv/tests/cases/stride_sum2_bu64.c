// Two arrays of unsigned bytes, 64-byte stride
#define ELEM uint8_t
#define STRIDE 64
#define COUNT 512
#define PASSES 8
#include "stride_sum2.h"
