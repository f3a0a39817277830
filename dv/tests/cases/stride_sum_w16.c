// Signed words, 16-byte stride
#define ELEM int32_t
#define STRIDE 16
#define COUNT 2048
#define PASSES 6
#include "stride_sum.h"
