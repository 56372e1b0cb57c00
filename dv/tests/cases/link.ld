/* =============================================================================
 * link.ld
 * Test program layout in testbench RAM
 * ========================================================================== */

OUTPUT_ARCH(riscv)
ENTRY(_start)

/* Testbench memory map: RAM is 1 MiB at 0x8000_0000, the device range is
 * 4 KiB at 0x1000_0000. Everything else answers with an access error. */
MEMORY
{
  RAM    (rwx) : ORIGIN = 0x80000000, LENGTH = 0x100000
  DEVICE (rw)  : ORIGIN = 0x10000000, LENGTH = 0x1000
}

PROVIDE(__device_base = ORIGIN(DEVICE));
PROVIDE(__device_size = LENGTH(DEVICE));
PROVIDE(__stack_top = ORIGIN(RAM) + LENGTH(RAM));

SECTIONS
{
  .text : ALIGN(64)
  {
    *(.text.init)
    *(.text .text.*)
  } > RAM

  .rodata : ALIGN(64)
  {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > RAM

  /* HTIF mailbox, one line each so the host polls nothing else */
  .tohost : ALIGN(64)
  {
    *(.tohost)
  } > RAM

  .data : ALIGN(64)
  {
    __global_pointer$ = . + 0x800;
    *(.data .data.* .sdata .sdata.*)
  } > RAM

  .bss (NOLOAD) : ALIGN(64)
  {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > RAM

  /DISCARD/ : { *(.comment) *(.note*) *(.eh_frame*) }
}
