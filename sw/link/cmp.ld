/* Idaho-SCP compute-hart programs (RV32IMAC).
 *
 * Code, data and stacks in the memory window at 0x8000_0000 (AXI4, cacheable). Code and
 * read-only data from 0x8000_0000 (at most 64 KB); tohost/fromhost at the fixed address
 * 0x8001_0000, which the testbenches watch for stores, then data and bss. Every hart has a
 * 4 KB stack below 0x8004_0000, selected from its hart index (crt0). The image does not use
 * the TCMs, so it is the same in both shipped configurations.
 */
OUTPUT_ARCH("riscv")
ENTRY(_start)

MEMORY
{
  code (rx) : ORIGIN = 0x80000000, LENGTH = 64K
  data (rw) : ORIGIN = 0x80010000, LENGTH = 128K
  stck (rw) : ORIGIN = 0x80030000, LENGTH = 64K
}

SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > code
  .rodata : {
    . = ALIGN(4);
    *(.rodata .rodata.* .srodata .srodata.*)
  } > code
  .tohost ORIGIN(data) : {
    KEEP(*(.tohost))
  } > data
  .data : {
    . = ALIGN(4);
    *(.data .data.* .sdata .sdata.*)
  } > data
  .bss (NOLOAD) : {
    . = ALIGN(4);
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(4);
    __bss_end = .;
  } > data
  __stack_top = ORIGIN(stck) + LENGTH(stck);
  __stack_per_hart = 0x1000;
  __global_pointer$ = ORIGIN(data) + 0x800;
  /DISCARD/ : { *(.riscv.attributes) *(.comment) *(.note*) }
}
