/* ==========================================================================
 * isa_csr.S : CSR instructions and machine CSR fields
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        /* ------------------------------------------------------------ read-write forms */
        li      t0, 0x123456789abcdef0
        csrrw   t1, mscratch, t0
        csrrs   t2, mscratch, zero
        NK_EXPECT t2, 0x123456789abcdef0, 1
        li      t3, 0xff
        csrrs   t4, mscratch, t3
        csrrc   t5, mscratch, t0
        NK_EXPECT t5, 0x123456789abcdeff, 2
        csrr    t6, mscratch
        NK_EXPECT t6, 0x0f, 3

        /* ------------------------------------------------------------ immediate forms */
        csrrwi  a0, mscratch, 0x1f
        csrrsi  a1, mscratch, 0x0
        NK_EXPECT a1, 0x1f, 4
        csrrci  a2, mscratch, 0x3
        csrrsi  a3, mscratch, 0x10
        NK_EXPECT a3, 0x1c, 5

        /* ------------------------------------------------------------ trap registers */
        li      t0, 0x80001000
        csrw    mepc, t0
        csrr    t1, mepc
        NK_EXPECT t1, 0x80001000, 6
        li      t0, 0x8000000000000007
        csrw    mcause, t0
        csrr    t1, mcause
        NK_EXPECT t1, 0x8000000000000007, 7
        li      t0, 0xdeadbeef
        csrw    mtval, t0
        csrr    t1, mtval
        NK_EXPECT t1, 0xdeadbeef, 8

        /* ------------------------------------------------------------ trap vector modes */
        csrr    s0, mtvec
        la      t0, vectored_base
        ori     t0, t0, 1
        csrw    mtvec, t0
        csrr    t1, mtvec
        bne     t0, t1, fail_mtvec
        csrw    mtvec, s0

        csrr    a4, mhartid
        NK_EXPECT a4, 0, 14
        li      a0, 0
        ret

fail_mtvec:
        NK_FAIL 15

        .balign 256
vectored_base:
        NK_FAIL 16
