// Use case 3 at its longest, with an AHB load behind the stuck add. The load leaves for the AHB
// port before the add's flag arrives and queues there behind the released stores that still
// drain, so the retry and the rollback that follow the flag both wait for it. The loaded word lies
// outside the twelve stored ones, so nothing forwards it.
#define UC3_LOAD_BEHIND_ADD
#include "../uc3_worst/uc3_worst.c"
