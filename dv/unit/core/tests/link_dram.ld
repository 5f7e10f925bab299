/* ============================================================================
 * link_dram.ld : program and data in DRAM, stack in tile 0 memory
 * ========================================================================== */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  TILE (rwx) : ORIGIN = 0x10000000, LENGTH = 128K
  DRAM (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text   : { *(.text.init) *(.text .text.*) } > DRAM
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > DRAM
  .data   : { *(.data .data.* .sdata .sdata.*) } > DRAM
  .bss    : { *(.bss .bss.* .sbss .sbss.* COMMON) } > DRAM
  .dram   : { *(.dram .dram.*) } > DRAM
  .tohost (NOLOAD) : { . = ALIGN(64); tohost = .; . += 64; } > DRAM
  _stack_top = ORIGIN(TILE) + LENGTH(TILE);
}
