// Scale signed words, 24-byte stride
#define ELEM int32_t
#define STRIDE 24
#define COUNT 1024
#define PASSES 4
#include "stride_scale.h"
