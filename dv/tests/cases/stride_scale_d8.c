// Scale signed doublewords, unit stride
#define ELEM int64_t
#define STRIDE 8
#define COUNT 2048
#define PASSES 3
#include "stride_scale.h"
