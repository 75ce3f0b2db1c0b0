/* Cross-check image for QEMU's virt machine, whose RAM starts at 0x8000_0000 */
MEMORY
{
  ITCM (rx) : ORIGIN = 0x80000000, LENGTH = 32K
  DTCM (rw) : ORIGIN = 0x80100000, LENGTH = 32K
}

__mailbox = 0x80200000;
__qemu_exit = 0x00100000;

INCLUDE sections.ld
