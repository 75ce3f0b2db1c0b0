// The slow device reads of slow_read, each behind eight stores to AHB memory
#define QUEUED_STORES 8u
#include "../slow_read/slow_read.c"
