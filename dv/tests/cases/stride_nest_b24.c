// Signed bytes, 24-byte inner stride
#define ELEM int8_t
#define STRIDE 24
#define INNER_COUNT 32
#define OUTER_STEP 776
#define OUTER_COUNT 128
#define PASSES 4
#include "stride_nest.h"
