// Unsigned doublewords, 64-byte stride
#define ELEM uint64_t
#define STRIDE 64
#define COUNT 1024
#define PASSES 4
#include "stride_sum.h"
