// Leaves the core waiting while the host drives the blocks over the APB
#include "dor_rt.h"

int main(void) {
  for (;;) wait_for_interrupt();
}
