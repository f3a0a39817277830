# Four loads of one record in every iteration. When the two pairs leave the
# update queue with a cycle between them, each update finds its entry in the
# write-through buffer just as the other pair in U1 pushes it out.

#define FIELDS 4
#include "vp_record.inc"
