// Signed halfwords, 64-byte stride
#define ELEM int16_t
#define STRIDE 64
#define COUNT 512
#define PASSES 8
#include "stride_sum.h"
