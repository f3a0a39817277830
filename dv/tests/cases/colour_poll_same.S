#define POLL_SAME 1
#include "colour_poll.inc"
