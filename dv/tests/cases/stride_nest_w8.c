// Row walk of signed words in 8-byte slots
#define ELEM int32_t
#define STRIDE 8
#define INNER_COUNT 64
#define OUTER_STEP 520
#define OUTER_COUNT 64
#define PASSES 4
#include "stride_nest.h"
