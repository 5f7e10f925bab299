/* ==========================================================================
 * trap_causes.S : every synchronous exception cause of the core
 * ========================================================================== */
#include "nk_test.h"

#define HOLE 0x40000000

        .macro  CHECK cause, tval_reg, code
        NK_EXPECT s10, \cause, \code
        bne     s11, \tval_reg, 1f
        j       2f
1:      NK_FAIL \code + 100
2:
        .endm

        .text
        .globl  main
main:
        mv      s9, ra
        la      t0, handler
        csrw    mtvec, t0
        la      s0, buffer

        /* ------------------------------------------------------------ illegal instructions */
        li      s10, -1
bad0:   .word   0xffffffff
        li      t1, 0xffffffff
        CHECK   2, t1, 1
        li      s10, -1
bad1:   csrw    mhartid, zero
        li      t1, 0xf1401073
        CHECK   2, t1, 2
        li      s10, -1
bad2:   csrr    t2, 0x7c0
        li      t1, 0x7c0023f3
        CHECK   2, t1, 3
        li      s10, -1
bad3:   sret
        li      t1, 0x10200073
        CHECK   2, t1, 4
        li      s10, -1
bad4:   .word   0x0000a007
        li      t1, 0x0000a007
        CHECK   2, t1, 5

        /* ------------------------------------------------------------ breakpoint and ecall */
        li      s10, -1
brk:    ebreak
        la      t1, brk
        CHECK   3, t1, 6
        li      s10, -1
        ecall
        CHECK   11, zero, 7

        /* ------------------------------------------------------------ access faults on a hole */
        li      t1, HOLE
        ld      t2, 0(t1)
        CHECK   5, t1, 12
        sw      t2, 8(t1)
        addi    t1, t1, 8
        CHECK   7, t1, 13

        /* ------------------------------------------------------------ fetch from a hole */
        li      t1, HOLE + 0x100
        jalr    ra, 0(t1)
        CHECK   1, t1, 14

        /* ------------------------------------------------------------ ecall from U mode */
        li      t0, -1
        csrw    pmpaddr0, t0
        li      t0, PMP_NAPOT | PMP_R | PMP_W | PMP_X
        csrw    pmpcfg0, t0
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user_code
        csrw    mepc, t0
        li      s10, -1
        mret
user_code:
        ecall
        CHECK   8, zero, 15

        /* the trap went back to M mode, so M-only CSRs are reachable */
        csrr    t0, mscratch
        mv      ra, s9
        li      a0, 0
        ret

/* ==========================================================================
 * Handler: record cause and mtval, resume after the instruction
 * ========================================================================== */
        .balign 4
handler:
        csrr    s10, mcause
        csrr    s11, mtval
        li      t6, 1
        beq     s10, t6, fetch_fault
        li      t6, 8
        bne     s10, t6, skip
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
skip:
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
fetch_fault:
        csrw    mepc, ra
        mret

        .data
        .balign 64
buffer: .zero   64
