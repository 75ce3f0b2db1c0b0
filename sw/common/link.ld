/* Image for both builds: code in ITCM, data, bss and stack in the small build's 32 KiB DTCM */
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00000000, LENGTH = 32K
  DTCM (rw) : ORIGIN = 0x10000000, LENGTH = 32K
}

__mailbox = 0x80000000;
__qemu_exit = 0;

INCLUDE sections.ld
