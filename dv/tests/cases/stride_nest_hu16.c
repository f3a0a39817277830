// Short inner loops of unsigned halfwords, 16-byte stride
#define ELEM uint16_t
#define STRIDE 16
#define INNER_COUNT 16
#define OUTER_STEP 264
#define OUTER_COUNT 256
#define PASSES 4
#include "stride_nest.h"
