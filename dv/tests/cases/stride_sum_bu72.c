// Unsigned bytes, 72-byte stride
#define ELEM uint8_t
#define STRIDE 72
#define COUNT 1024
#define PASSES 4
#include "stride_sum.h"
