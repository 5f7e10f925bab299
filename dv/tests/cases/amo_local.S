/* ==========================================================================
 * amo_local.S : AMOs and LR/SC in tile memory, and where atomics fault
 * ========================================================================== */
#include "nk_test.h"

        .macro  CHECK cause, tval_reg, code
        NK_EXPECT s10, \cause, \code
        beq     s11, \tval_reg, 1f
        NK_FAIL \code + 100
1:
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s0, NK_SMEM_BASE + 0x1000
        li      s1, NK_SMEM_BASE + 5 * NK_SMEM_TILE_SIZE + 0x2000

        .irp    base, s0, s1
        /* ------------------------------------------------------------ every AMO, both widths */
        li      t0, 0x8000000000000005
        sd      t0, 0(\base)
        sd      t0, 8(\base)
        li      t1, -3
        amoadd.d a0, t1, (\base)
        amoxor.d a1, t1, (\base)
        amoand.d a2, t0, (\base)
        amoor.d a3, t1, (\base)
        amomin.d a4, t0, (\base)
        amomax.d a5, t1, (\base)
        amominu.d a6, t1, (\base)
        amomaxu.d a7, t0, (\base)
        amoswap.d t2, t1, (\base)
        ld      t3, 0(\base)
        NK_EXPECT t3, -3, 1
        addi    t4, \base, 8
        amoadd.w a0, t1, (t4)
        addi    t4, \base, 12
        amoadd.w a1, t1, (t4)
        amomin.w a2, t1, (t4)
        amomaxu.w a3, t1, (t4)
        amoswap.w a4, zero, (t4)
        ld      t3, 8(\base)
        NK_EXPECT t3, 0x0000000000000002, 2

        /* ------------------------------------------------------------ LR/SC success and local failures */
        lr.d    a0, (\base)
        sc.d    a1, t0, (\base)
        NK_EXPECT a1, 0, 3
        sc.d    a1, t1, (\base)
        NK_EXPECT a1, 1, 4
        addi    t4, \base, 8
        lr.w    a0, (t4)
        addi    t4, \base, 16
        sc.w    a1, t1, (t4)
        NK_EXPECT a1, 1, 5
        lr.d    a0, (\base)
        sw      zero, 4(\base)
        sc.d    a1, t1, (\base)
        NK_EXPECT a1, 1, 6
        ld      t3, 0(\base)
        NK_EXPECT t3, 5, 7
        lr.d    a0, (\base)
        ecall
        sc.d    a1, t1, (\base)
        NK_EXPECT a1, 1, 8
        .endr

        /* ------------------------------------------------------------ atomics outside tile memory fault */
        la      s2, dram_word
        li      s10, -1
        amoadd.d a0, t1, (s2)
        CHECK   7, s2, 10
        li      s10, -1
        lr.d    a0, (s2)
        CHECK   5, s2, 11
        /* the LR trapped, so the core fails this SC without a request and
           it cannot reach the tile port check */
        li      s10, -1
        sc.w    a0, t1, (s2)
        NK_EXPECT s10, -1, 12
        NK_EXPECT a0, 1, 14
        li      s2, NK_CTRL_BASE + NK_HR_MTIMECMP_OFFSET
        li      s10, -1
        amoswap.d a0, t1, (s2)
        CHECK   7, s2, 13

        li      a0, 0
        ret

        .balign 4
handler:
        csrr    s10, mcause
        csrr    s11, mtval
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret

        .data
        .balign 64
dram_word:
        .dword  0
