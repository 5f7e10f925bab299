/* ==========================================================================
 * vec_strided_indexed.S : strided, indexed and fault-only-first accesses
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

#define NAPOT_4K(reg, label)  la reg, label; srli reg, reg, 2; ori reg, reg, 0x1ff

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ source data */
        la      a2, source
        li      t0, 0x8877665544332211
        li      t1, 0x0102030405060708
        li      t2, 128
1:      sd      t0, 0(a2)
        add     t0, t0, t1
        addi    a2, a2, 8
        addi    t2, t2, -1
        bnez    t2, 1b

        /* ------------------------------------------------------------ strides: positive, negative, zero */
        li      t0, 21
        vsetvli s3, t0, e32, m2, tu, mu
        la      a2, source
        li      t1, 12
        vlse32.v v8, (a2), t1
        SHOW    v8, 2
        la      a2, source + 1000
        li      t1, -20
        vlse32.v v8, (a2), t1
        SHOW    v8, 2
        li      t1, 0
        vlse32.v v10, (a2), t1
        SHOW    v10, 2
        la      a3, target
        li      t1, 24
        vsse32.v v8, (a3), t1

        /* ------------------------------------------------------------ indexed with every index width */
        li      t0, 16
        vsetvli s3, t0, e8, m1, tu, mu
        vid.v   v4
        li      t1, 40
        vmul.vx v4, v4, t1
        vsetvli s3, t0, e64, m2, tu, mu
        la      a2, source
        vluxei8.v v12, (a2), v4
        SHOW    v12, 2
        vsetvli s3, t0, e16, m1, tu, mu
        vid.v   v5
        li      t1, 62
        vmul.vx v5, v5, t1
        vsetvli s3, t0, e16, m1, tu, mu
        vloxei16.v v14, (a2), v5
        SHOW    v14
        vsetvli s3, t0, e32, m1, tu, mu
        vid.v   v6
        vsll.vi v6, v6, 4
        vluxei32.v v15, (a2), v6, v0.t
        SHOW    v15
        vsetvli s3, t0, e64, m2, tu, mu
        vid.v   v16
        vsll.vi v16, v16, 3
        vsetvli s3, t0, e8, m1, tu, mu
        vloxei64.v v26, (a2), v16
        SHOW    v26
        la      a3, target + 512
        vsuxei64.v v26, (a3), v16
        vsetvli s3, t0, e16, m1, tu, mu
        vsoxei16.v v14, (a3), v5

        /* ------------------------------------------------------------ fault-only-first stops at the guard page */
        la      t0, handler
        csrw    mtvec, t0
        NAPOT_4K(t0, guard)
        csrw    pmpaddr0, t0
        li      t0, -1
        csrw    pmpaddr1, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | PMP_NAPOT
        csrw    pmpcfg0, t0
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user
        csrw    mepc, t0
        mret
user:
        li      t0, 16
        vsetvli s3, t0, e64, m2, tu, mu
        la      a2, guard - 40
        vle64ff.v v20, (a2)
        csrr    s4, vl
        ecall
        NK_EXPECT s4, 5, 1
        SHOW    v20, 2

        /* ------------------------------------------------------------ everything stored */
        la      a0, target
        li      a1, 1024
        call    show_bytes

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        .balign 4
handler:
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret

        SHOW_SUPPORT

        .data
        .balign 64
source: .zero   1024
target: .zero   1024
        .balign 4096
        .zero   4096
guard:  .zero   4096
