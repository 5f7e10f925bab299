/* ==========================================================================
 * nk_link.ld : test program layout in DRAM
 * ========================================================================== */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  DRAM (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

NK_HARTS       = 16;
NK_STACK_BYTES = 0x2000;

SECTIONS
{
  /* ---------------------------------------------------------------- code */
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > DRAM

  /* ---------------------------------------------------------------- program end word */
  .tohost ALIGN(64) : {
    KEEP(*(.tohost))
    . = ALIGN(64);
  } > DRAM

  /* ---------------------------------------------------------------- data */
  .rodata ALIGN(64) : {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > DRAM

  .data ALIGN(64) : {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > DRAM

  .bss ALIGN(64) : {
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(64);
  } > DRAM

  /* ---------------------------------------------------------------- stacks, one per hart */
  .stack ALIGN(4096) (NOLOAD) : {
    __stack_bottom = .;
    . += NK_HARTS * NK_STACK_BYTES;
    __stack_top = .;
  } > DRAM

  _end = .;

  /* ---------------------------------------------------------------- configuration writes */
  .nk_config 0 (INFO) : {
    KEEP(*(.nk_config))
  }

  .nk_config_run 0 (INFO) : {
    KEEP(*(.nk_config_run))
  }
}
