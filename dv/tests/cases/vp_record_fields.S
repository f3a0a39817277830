# Six loads of one record in every iteration. With six entries in turn and a
# pair leaving the update queue every cycle, an update's last write has often
# left the write-through buffer, so most updates read their bank.

#define FIELDS 6
#include "vp_record.inc"
