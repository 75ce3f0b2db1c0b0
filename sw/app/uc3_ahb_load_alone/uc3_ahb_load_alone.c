// Use case 3 at its longest with an AHB load behind the stuck add and no store ahead of it. The
// fence ends an epoch, the add is the 127th instruction of the next one, and the load behind it
// has the AHB port to itself, so the rollback that each flag leads to waits for its 200 wait
// states and no more.
#define UC3_LOAD_BEHIND_ADD
#define UC3_NO_STORES
#include "../uc3_worst/uc3_worst.c"
