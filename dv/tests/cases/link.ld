OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  RAM (rwx) : ORIGIN = 0x80000000, LENGTH = 4M
  FAR (rwx) : ORIGIN = 0x80800000, LENGTH = 1M
}

SECTIONS
{
  /* MAIN PROGRAM */
  .text 0x80000000 : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > RAM

  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > RAM
  .data : ALIGN(16) { *(.data .data.* .sdata .sdata.*) } > RAM
  .bss (NOLOAD) : ALIGN(16) { *(.bss .bss.* .sbss .sbss.* COMMON) } > RAM

  .stack (NOLOAD) : ALIGN(16) {
    . += 16K;
    stack_top = .;
  } > RAM

  /* FIXED PAGES FOR TRANSLATION TESTS */
  .pagetables 0x80180000 : { KEEP(*(.pagetables)) } > RAM
  .pages 0x80190000 : { KEEP(*(.pages)) } > RAM
  .megapage 0x80200000 : { KEEP(*(.megapage)) } > RAM

  /* CODE BEYOND THE MAIN BTB'S REACH FROM THE MAIN PROGRAM */
  .far 0x80800000 : { KEEP(*(.far)) } > FAR

  /DISCARD/ : { *(.comment) *(.note .note.*) *(.riscv.attributes) *(.eh_frame*) }
}

ASSERT(stack_top <= 0x80180000, "main program overlaps the page tables")
ASSERT(SIZEOF(.pagetables) <= 0x10000, "page tables overlap the 4 KiB pages")
ASSERT(SIZEOF(.pages) <= 0x70000, "4 KiB pages overlap the megapage")
ASSERT(SIZEOF(.megapage) <= 0x200000, "megapage section exceeds 2 MiB")
