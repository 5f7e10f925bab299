/* ==========================================================================
 * vec_reduce.S : integer and widening reductions at every SEW and LMUL
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Operand groups: v8 (vs2) and v16 (vs1) hold random words with zero, all
   ones and minimum values mixed in, and v0 is a random mask. Every result is
   written to v1, refilled before each reduction, so that its undisturbed
   elements show. */

        .macro  RED sew, lmul, text:vararg
        vsetvli t0, x0, e64, m1, tu, mu
        vmv.v.x v1, s1
        vsetvli zero, s4, e\sew, m\lmul, tu, mu
        \text
        vmv.x.s a3, v1
        SHOW    v1
        .endm

        .macro  SUITE sew, lmul
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        addi    s4, t0, -3

        /* single width */
        RED     \sew, \lmul, vredsum.vs v1, v8, v16
        RED     \sew, \lmul, vredsum.vs v1, v8, v16, v0.t
        RED     \sew, \lmul, vredand.vs v1, v8, v17
        RED     \sew, \lmul, vredand.vs v1, v16, v8, v0.t
        RED     \sew, \lmul, vredor.vs v1, v8, v18, v0.t
        RED     \sew, \lmul, vredxor.vs v1, v16, v9
        RED     \sew, \lmul, vredmin.vs v1, v8, v16, v0.t
        RED     \sew, \lmul, vredmin.vs v1, v16, v10
        RED     \sew, \lmul, vredminu.vs v1, v8, v19
        RED     \sew, \lmul, vredmax.vs v1, v16, v11
        RED     \sew, \lmul, vredmaxu.vs v1, v8, v16, v0.t
        RED     \sew, \lmul, vredmaxu.vs v1, v16, v12

        /* widening, the sum at 2 x SEW */
        .if \sew < 64
        RED     \sew, \lmul, vwredsum.vs v1, v8, v16
        RED     \sew, \lmul, vwredsum.vs v1, v16, v13, v0.t
        RED     \sew, \lmul, vwredsumu.vs v1, v8, v14, v0.t
        RED     \sew, \lmul, vwredsumu.vs v1, v16, v8
        .endif

        /* one element, and the destination as the scalar source */
        li      s5, 1
        vsetvli zero, s5, e\sew, m\lmul, tu, mu
        vmv1r.v v2, v16
        vredmax.vs v2, v8, v2
        vredxor.vs v2, v16, v2, v0.t
        vmv.x.s a4, v2
        SHOW    v2

        /* no element leaves the destination alone */
        vsetivli zero, 0, e\sew, m\lmul, tu, mu
        vmv1r.v v2, v17
        vredsum.vs v2, v8, v16
        .if \sew < 64
        vwredsumu.vs v2, v8, v16
        .endif
        SHOW    v2
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ operands */
        la      a2, operands
        li      t0, 0x2545f4914f6cdd1d
        li      t1, 0x5851f42d4c957f2d
        li      t2, 0x14057b7ef767814f
        li      t3, 192
1:      mul     t0, t0, t1
        add     t0, t0, t2
        sd      t0, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 1b
        la      a2, operands
        sd      zero, 24(a2)
        li      t0, -1
        sd      t0, 40(a2)
        li      t0, 0x8000000000000000
        sd      t0, 56(a2)
        li      t0, 0x8080808080808080
        sd      t0, 592(a2)
        sd      zero, 600(a2)
        li      t0, 0x8000800080008000
        sd      t0, 1000(a2)
        li      t0, 0xffffffff80000000
        sd      t0, 1008(a2)
        vl8re64.v v8, (a2)
        addi    a2, a2, 512
        vl8re64.v v16, (a2)
        addi    a2, a2, 512
        vsetvli t0, x0, e8, m8, tu, mu
        vlm.v   v0, (a2)

        li      s1, 0x5a5a5a5a5a5a5a5a
        li      s2, 0x80000000fffe0011
        li      s3, 0xfffffffffffffff9

        /* ------------------------------------------------------------ every SEW and LMUL */
        .irp    sew, 8, 16, 32, 64
        .irp    lmul, 1, 2, 4, 8
        SUITE   \sew, \lmul
        .endr
        .endr

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT

        .data
        .balign 64
operands:
        .zero   1536
