OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  itcm (rx) : ORIGIN = 0x00000000, LENGTH = 64K
  dtcm (rw) : ORIGIN = 0x00020000, LENGTH = 128K
  cached (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
  testend (rw) : ORIGIN = 0x7FFFF000, LENGTH = 4K
}

SECTIONS
{
  /* gaps between packets are filled with the canonical nop, written in the
     big-endian order that ld uses for fill patterns */
  .text : ALIGN(16)
  {
    KEEP(*(.text.boot))
    *(.text .text.*)
  } > cached =0x13000000

  /* traps vector to address 0, where a one-packet loop waits */
  .trap_loop :
  {
    LONG(0x00000013) LONG(0x00000013) LONG(0x00000013) LONG(0x0000006F)
  } > itcm

  .data : ALIGN(16)
  {
    *(.rodata .rodata.* .srodata .srodata.*)
    *(.data .data.* .sdata .sdata.*)
  } > dtcm

  .bss (NOLOAD) : ALIGN(16)
  {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } > dtcm

  /* the stack section reserves the rest of the d-tcm so that qemu maps it too */
  .stack (NOLOAD) : ALIGN(16)
  {
    . = ORIGIN(dtcm) + LENGTH(dtcm);
  } > dtcm
  __stack_top = ORIGIN(dtcm) + LENGTH(dtcm);

  /* qemu-riscv32 needs the test end word mapped, the dsp sends it to axi */
  .testend (NOLOAD) :
  {
    . = . + LENGTH(testend);
  } > testend

  /DISCARD/ : { *(.comment) *(.note .note.*) *(.riscv.attributes) }
}
