/* ==========================================================================
 * bus_error.S : DRAM error responses give zero data and the error interrupt
 * ========================================================================== */
#include "nk_test.h"

        NK_CONFIG 0x0028, 0x1

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        la      s0, nk_bus_error_blocks
        la      s1, good_block

        /* ------------------------------------------------------------ loads return zero, without a trap */
        ld      a0, 0(s0)
        NK_EXPECT a0, 0, 1
        lw      a1, 64 + 12(s0)
        NK_EXPECT a1, 0, 2
        ld      a2, 0(s1)
        NK_EXPECT a2, 0x600d600d600d600d, 3

        /* ------------------------------------------------------------ stores are acknowledged and lost */
        li      t0, 0x1234
        sd      t0, 8(s0)
        sd      t0, 8(s1)
        fence
        ld      a3, 8(s1)
        NK_EXPECT a3, 0x1234, 4

        /* ------------------------------------------------------------ vector loads read zero elements */
        vsetivli zero, 8, e64, m1, tu, mu
        vle64.v v2, (s0)
        vmv.x.s a4, v2
        NK_EXPECT a4, 0, 5

        /* ------------------------------------------------------------ a refill error faults the fetch */
        la      t0, fetch_handler
        csrw    mtvec, t0
        li      s10, -1
        addi    t1, s0, 64
        jalr    ra, 0(t1)
        NK_EXPECT s10, 1, 6
        NK_EXPECT s11, 0, 7

        /* ------------------------------------------------------------ the logged errors interrupt hart 0 */
        li      t0, MIP_MEIP
        csrs    mie, t0
1:      wfi
        csrr    t1, mip
        and     t1, t1, t0
        beqz    t1, 1b
        csrc    mie, t0

        mv      ra, s9
        li      a0, 0
        ret

        .balign 4
fetch_handler:
        csrr    s10, mcause
        csrr    t6, mtval
        addi    t5, s0, 64
        sub     s11, t6, t5
        csrw    mepc, ra
        mret

        .data
        .balign 64
        .globl  nk_bus_error_blocks
nk_bus_error_blocks:
        .rept   16
        .dword  0xbadbadbadbadbad0
        .endr
good_block:
        .rept   8
        .dword  0x600d600d600d600d
        .endr
