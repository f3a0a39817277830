// Two arrays of signed doublewords, 16-byte stride
#define ELEM int64_t
#define STRIDE 16
#define COUNT 1536
#define PASSES 4
#include "stride_sum2.h"
