// The short control law with the wheel lines at 41 cycles a bit
#define CONTROL_PERIOD_CYCLES 6000u
#define CONTROL_CYCLES 12u
#define CONTROL_BAUD_DIV 41u
#include "../control_law/control_law.c"
