/* Bare-metal cross-check program, loaded at the start of QEMU virt RAM */
OUTPUT_ARCH(riscv)
ENTRY(_start)
SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.start) *(.text*) }
  .rodata : { *(.rodata*) }
  .data : { *(.data*) *(.sdata*) }
  .bss : { *(.bss*) *(.sbss*) *(COMMON) }
  . = ALIGN(16);
  . += 0x4000;
  stack_top = .;
  ASSERT(. < 0x80100000, "program overlaps the page-table region")
}
