// Column walk of signed doublewords, rows 72 bytes apart
#define ELEM int64_t
#define STRIDE 72
#define INNER_COUNT 512
#define OUTER_STEP 8
#define OUTER_COUNT 9
#define PASSES 3
#include "stride_nest.h"
