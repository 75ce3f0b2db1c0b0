// The control law over a few short periods, for the fault-injection runs
#define CONTROL_PERIOD_CYCLES 6000u
#define CONTROL_CYCLES 12u
#include "../control_law/control_law.c"
