// Signed bytes, one per line, over twice the cache size
#define ELEM int8_t
#define STRIDE 64
#define COUNT 2048
#define PASSES 4
#include "stride_sum.h"
