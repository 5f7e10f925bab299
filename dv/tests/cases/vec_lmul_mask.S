/* ==========================================================================
 * vec_lmul_mask.S : merge, carry, compare and mask groups at every SEW and LMUL
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Operand groups: v8 (vs2) and v16 (vs1) hold random words with zero, all
   ones and minimum values mixed in, v0 is a random mask and v24 the
   destination. vl is three below VLMAX, so every result shows its tail. */

/* destination refilled at EEW 64 before each instruction */
        .macro  FRESH sew, lmul
        vsetvli t0, x0, e64, m8, tu, mu
        vmv.v.x v24, s1
        vsetvli zero, s4, e\sew, m\lmul, tu, mu
        .endm

        .macro  OP sew, lmul, text:vararg
        FRESH   \sew, \lmul
        \text
        KEEP    v24, \lmul
        .endm

/* A mask destination is one register, refilled the same way. It is stored
   with vsm.v, because a whole-register store would read it as data. */
        .macro  MASKOP sew, lmul, text:vararg
        vsetvli t0, x0, e8, m8, tu, mu
        vmv.v.x v24, s1
        vmsne.vi v1, v24, 0
        vmxor.mm v1, v1, v0
        vsetvli zero, s4, e\sew, m\lmul, tu, mu
        \text
        vsetvli t0, x0, e8, m8, tu, mu
        KEEP_MASK v1
        vsetvli zero, s4, e\sew, m\lmul, tu, mu
        .endm

        .macro  SUITE sew, lmul
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        addi    s4, t0, -3
        vsetvli zero, s4, e\sew, m\lmul, tu, mu

        /* merge and moves */
        OP      \sew, \lmul, vmerge.vvm v24, v8, v16, v0
        OP      \sew, \lmul, vmerge.vxm v24, v8, s2, v0
        OP      \sew, \lmul, vmerge.vim v24, v16, -11, v0
        OP      \sew, \lmul, vmv.v.v v24, v8
        OP      \sew, \lmul, vmv.v.x v24, s3
        OP      \sew, \lmul, vmv.v.i v24, 10
        OP      \sew, \lmul, vmv.s.x v24, s2
        vmv.x.s a3, v8
        vmv.x.s a4, v16

        /* add and subtract with carry */
        OP      \sew, \lmul, vadc.vvm v24, v8, v16, v0
        OP      \sew, \lmul, vadc.vim v24, v8, -1, v0
        OP      \sew, \lmul, vsbc.vxm v24, v16, s2, v0
        MASKOP  \sew, \lmul, vmadc.vvm v1, v8, v16, v0
        MASKOP  \sew, \lmul, vmadc.vi v1, v16, 5
        MASKOP  \sew, \lmul, vmsbc.vv v1, v8, v16
        MASKOP  \sew, \lmul, vmsbc.vxm v1, v16, s3, v0

        /* compares into a mask */
        MASKOP  \sew, \lmul, vmseq.vv v1, v8, v16, v0.t
        MASKOP  \sew, \lmul, vmseq.vi v1, v8, 0
        MASKOP  \sew, \lmul, vmsne.vx v1, v8, s2
        MASKOP  \sew, \lmul, vmsltu.vv v1, v8, v16
        MASKOP  \sew, \lmul, vmslt.vx v1, v16, s3, v0.t
        MASKOP  \sew, \lmul, vmsleu.vi v1, v8, 7, v0.t
        MASKOP  \sew, \lmul, vmsle.vv v1, v16, v8
        MASKOP  \sew, \lmul, vmsgtu.vx v1, v8, s2, v0.t
        MASKOP  \sew, \lmul, vmsgt.vi v1, v16, -4

        /* mask results counted and scanned */
        vmslt.vv v2, v8, v16
        vcpop.m a3, v2
        vcpop.m a4, v2, v0.t
        vfirst.m a5, v2
        vfirst.m a6, v2, v0.t
        MASKOP  \sew, \lmul, vmsbf.m v1, v2
        MASKOP  \sew, \lmul, vmsif.m v1, v2, v0.t
        MASKOP  \sew, \lmul, vmsof.m v1, v2
        OP      \sew, \lmul, viota.m v24, v2
        OP      \sew, \lmul, viota.m v24, v2, v0.t
        OP      \sew, \lmul, vid.v v24, v0.t
        MASKOP  \sew, \lmul, vmand.mm v1, v2, v0
        MASKOP  \sew, \lmul, vmorn.mm v1, v2, v0
        MASKOP  \sew, \lmul, vmxnor.mm v1, v0, v2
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
        KEEP_INIT

        /* ------------------------------------------------------------ every SEW and LMUL */
        .irp    sew, 8, 16, 32, 64
        .irp    lmul, 1, 2, 4, 8
        SUITE   \sew, \lmul
        .endr
        .endr
        KEEP_CHECK

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 81920

        .data
        .balign 64
operands:
        .zero   1536
