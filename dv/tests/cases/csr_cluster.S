/* ==========================================================================
 * csr_cluster.S : CSR values particular to the Nootka-MC core
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        /* ------------------------------------------------------------ identification */
        csrr    t0, misa
        li      t1, 0x8000000000101101
        bne     t0, t1, fail_misa
        csrr    t0, mvendorid
        NK_EXPECT t0, 0, 1
        csrr    t0, vlenb
        NK_EXPECT t0, 64, 2

        /* ------------------------------------------------------------ mepc alignment */
        li      t0, 0x80001003
        csrw    mepc, t0
        csrr    t1, mepc
        NK_EXPECT t1, 0x80001000, 13

        /* ------------------------------------------------------------ barrier interrupt bits */
        li      t0, MIP_BARRIER
        csrs    mie, t0
        csrr    t1, mie
        and     t1, t1, t0
        NK_EXPECT t1, MIP_BARRIER, 3
        csrs    mip, t0
        csrr    t1, mip
        and     t1, t1, t0
        NK_EXPECT t1, MIP_BARRIER, 4
        csrc    mip, t0
        csrr    t1, mip
        and     t1, t1, t0
        NK_EXPECT t1, 0, 5
        csrc    mie, t0

        /* ------------------------------------------------------------ software cannot set MSIP through mip */
        li      t0, MIP_MSIP
        csrs    mip, t0
        csrr    t1, mip
        and     t1, t1, t0
        NK_EXPECT t1, 0, 6

        /* ------------------------------------------------------------ PMP address granularity */
        li      t0, 0x20000001
        csrw    pmpaddr3, t0
        csrr    t1, pmpaddr3
        NK_EXPECT t1, 0x20000000, 7
        li      t0, (PMP_NAPOT | PMP_R) << 24
        csrw    pmpcfg0, t0
        csrr    t1, pmpaddr3
        NK_EXPECT t1, 0x20000001, 8
        csrw    pmpcfg0, zero

        /* ------------------------------------------------------------ entries past the eighth */
        li      t0, -1
        csrw    pmpaddr8, t0
        csrr    t1, pmpaddr8
        NK_EXPECT t1, 0, 9
        csrw    pmpcfg2, t0
        csrr    t1, pmpcfg2
        NK_EXPECT t1, 0, 10

        /* ------------------------------------------------------------ read-only vector CSRs */
        la      t0, handler
        csrw    mtvec, t0
        li      s10, 0
        csrw    vl, zero
        NK_EXPECT s10, 2, 11

        /* ------------------------------------------------------------ mstatus fields */
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        csrr    t1, mstatus
        and     t1, t1, t0
        NK_EXPECT t1, 0, 29
        csrs    mstatus, t0
        csrr    t1, mstatus
        and     t1, t1, t0
        NK_EXPECT t1, MSTATUS_MPP, 30
        li      t0, MSTATUS_MPIE
        csrs    mstatus, t0
        csrsi   mstatus, MSTATUS_MIE
        csrr    t1, mstatus
        andi    t1, t1, MSTATUS_MIE | MSTATUS_MPIE
        NK_EXPECT t1, MSTATUS_MIE | MSTATUS_MPIE, 31
        csrci   mstatus, MSTATUS_MIE

        /* ------------------------------------------------------------ mret without a trap */
        la      t0, after_mret
        csrw    mepc, t0
        li      t0, MSTATUS_MPP
        csrs    mstatus, t0
        mret
        NK_FAIL 32
after_mret:
        csrr    t1, mstatus
        andi    t1, t1, MSTATUS_MIE
        NK_EXPECT t1, MSTATUS_MIE, 33
        csrci   mstatus, MSTATUS_MIE

        li      a0, 0
        ret
fail_misa:
        NK_FAIL 12

        .balign 4
handler:
        csrr    s10, mcause
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
