// Unit-stride sum of signed doublewords
#define ELEM int64_t
#define STRIDE 8
#define COUNT 4096
#define PASSES 4
#include "stride_sum.h"
