# ============================================================================
# kernel_start.S : bare-metal start of the C workload
# ============================================================================

  .section .text.init
  .globl _start
_start:
  la    sp, _stack_top
  la    t0, trap
  csrw  mtvec, t0
  call  kernel_main
trap:
  li    t0, 0xfff
  la    t1, tohost
  sd    t0, 0(t1)
1:
  j     1b
