// Unsigned halfwords, 24-byte stride
#define ELEM uint16_t
#define STRIDE 24
#define COUNT 2048
#define PASSES 4
#include "stride_sum.h"
