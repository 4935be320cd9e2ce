/* Idaho-SCP control-core programs (RV32EMC).
 *
 * Code and read-only data in the ITCM from 0x0000_0000; tohost/fromhost, data, bss and the
 * stack in the control core's private DTCM window from 0x0010_0000. The sizes are those of the
 * smallest configuration (bringup-min: 4 KB ITCM, 4 KB DTCM of which the lowest 1 KB is the
 * private window), so one image runs in both shipped configurations. tohost sits at the fixed
 * address 0x0010_0000, which the testbenches watch for stores.
 */
OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  itcm  (rx) : ORIGIN = 0x00000000, LENGTH = 4K
  dpriv (rw) : ORIGIN = 0x00100000, LENGTH = 1K
  dshr  (rw) : ORIGIN = 0x00100400, LENGTH = 3K
}

SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > itcm
  .rodata : {
    . = ALIGN(4);
    *(.rodata .rodata.* .srodata .srodata.*)
  } > itcm
  .tohost ORIGIN(dpriv) : {
    KEEP(*(.tohost))
  } > dpriv
  .data : {
    . = ALIGN(4);
    *(.data .data.* .sdata .sdata.*)
  } > dpriv
  .bss (NOLOAD) : {
    . = ALIGN(4);
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(4);
    __bss_end = .;
  } > dpriv
  /* Data shared with the compute harts (outside the private window). */
  .shared (NOLOAD) : {
    *(.shared .shared.*)
  } > dshr
  __stack_top = ORIGIN(dpriv) + LENGTH(dpriv);
  __global_pointer$ = ORIGIN(dpriv) + 0x400;
  ASSERT(__bss_end <= __stack_top - 256, "control-core data leaves less than 256 bytes of stack")
  /DISCARD/ : { *(.riscv.attributes) *(.comment) *(.note*) }
}
