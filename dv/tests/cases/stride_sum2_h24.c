// Two arrays of signed halfwords, 24-byte stride
#define ELEM int16_t
#define STRIDE 24
#define COUNT 1024
#define PASSES 6
#include "stride_sum2.h"
