/* ============================================================================
 * link_tile.ld : program in tile 0 memory, tohost in DRAM
 * ========================================================================== */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  TILE (rwx) : ORIGIN = 0x10000000, LENGTH = 128K
  DRAM (rw)  : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text   : { *(.text.init) *(.text .text.*) } > TILE
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > TILE
  .data   : { *(.data .data.* .sdata .sdata.*) } > TILE
  .bss    : { *(.bss .bss.* .sbss .sbss.* COMMON) } > TILE
  .dram   : { *(.dram .dram.*) } > DRAM
  .tohost (NOLOAD) : { . = ALIGN(64); tohost = .; . += 64; } > DRAM
  _stack_top = ORIGIN(TILE) + LENGTH(TILE);
}
