// The short control law over eight more periods, the fault-free reference for runs that reboot
#define CONTROL_PERIOD_CYCLES 6000u
#define CONTROL_CYCLES 20u
#include "../control_law/control_law.c"
