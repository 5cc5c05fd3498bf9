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
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) } > ram

  . = ALIGN(16);
  . = . + 0x4000;
  stack_top = .;
  /DISCARD/ : { *(.note.* .comment .riscv.attributes) }
}
