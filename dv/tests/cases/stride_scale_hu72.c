// Scale unsigned halfwords, 72-byte stride
#define ELEM uint16_t
#define STRIDE 72
#define COUNT 512
#define PASSES 6
#include "stride_scale.h"
