/* Test program layout */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 128M
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > ram

  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > ram

  /* Far code sits 4 MiB up, out of jal range of the rest */
  .text.far 0x80400000 : { *(.far) } > ram

  /* Pages that tests map, unmap and rewrite */
  .pages 0x80800000 : { *(.pages) } > ram

  /* A 2 MiB aligned region for megapage mappings */
  .mega 0x80A00000 : { *(.mega) } > ram

  .data 0x80C00000 : { *(.data .data.* .sdata .sdata.*) } > ram

  /* Jump targets more than 8 MiB from each other and from the code above */
  .text.region16 0x81000000 : { *(.region16) } > ram
  .text.region25 0x81900000 : { *(.region25) } > ram
  .text.region34 0x82200000 : { *(.region34) } > ram
  .text.region43 0x82B00000 : { *(.region43) } > ram
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) } > ram

  . = ALIGN(16);
  . = . + 0x4000;
  stack_top = .;
  /DISCARD/ : { *(.note.* .comment .riscv.attributes) }
}
