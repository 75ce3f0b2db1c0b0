// Store then poll on device registers in the same epoch, on the register fabric and the AHB
#include "dor_top.h"

#define POLLS 48u
#define AHB_DEVICE_WORD 0x80000200u

// INDEX, BIT, UNIT and TARGET of INJ_SEL; the bits between them read as zero
#define INJ_SEL_FIELDS 0x003F3F77u

int main(void) {
  uint32_t start = cycle_now();

  for (uint32_t i = 0; i < POLLS; i++) {
    uint32_t value = (i * 0x9E3779B1u) & INJ_SEL_FIELDS;
    reg_write(DOR_SAFETY_BASE + DOR_SAFETY_INJ_SEL, value);
    if (reg_read(DOR_SAFETY_BASE + DOR_SAFETY_INJ_SEL) != value) DOR_FAIL(1);

    reg_write(AHB_DEVICE_WORD, ~value);
    if (reg_read(AHB_DEVICE_WORD) != ~value) DOR_FAIL(2);

    // A priority write followed at once by its read, with an interrupt-free pending register
    reg_write(DOR_VIC_BASE + DOR_VIC_PRIO(8), i & 0x7u);
    if ((reg_read(DOR_VIC_BASE + DOR_VIC_PRIO(8)) & 0x7u) != (i & 0x7u)) DOR_FAIL(3);
  }
  reg_write(DOR_SAFETY_BASE + DOR_SAFETY_INJ_SEL, 0);
  report(0, cycle_now() - start);
  return (int)DOR_PASS;
}
