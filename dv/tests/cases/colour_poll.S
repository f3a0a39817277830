#define POLL_SAME 0
#include "colour_poll.inc"
