// Scale unsigned bytes, 16-byte stride
#define ELEM uint8_t
#define STRIDE 16
#define COUNT 2048
#define PASSES 3
#include "stride_scale.h"
