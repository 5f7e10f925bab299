/* ==========================================================================
 * vec_lmul_int.S : single-width integer groups at every SEW and LMUL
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

        .macro  SUITE sew, lmul
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        addi    s4, t0, -3
        vsetvli zero, s4, e\sew, m\lmul, tu, mu

        /* add, subtract, logic */
        OP      \sew, \lmul, vadd.vv v24, v8, v16, v0.t
        OP      \sew, \lmul, vadd.vi v24, v8, -9
        OP      \sew, \lmul, vsub.vx v24, v8, s2, v0.t
        OP      \sew, \lmul, vrsub.vi v24, v8, 13
        OP      \sew, \lmul, vrsub.vx v24, v16, s3, v0.t
        OP      \sew, \lmul, vand.vx v24, v8, s2
        OP      \sew, \lmul, vor.vv v24, v8, v16, v0.t
        OP      \sew, \lmul, vxor.vi v24, v16, -6

        /* shifts */
        OP      \sew, \lmul, vsll.vv v24, v8, v16
        OP      \sew, \lmul, vsll.vi v24, v8, 31, v0.t
        OP      \sew, \lmul, vsrl.vx v24, v8, s3, v0.t
        OP      \sew, \lmul, vsra.vi v24, v16, 7
        OP      \sew, \lmul, vsra.vv v24, v8, v16, v0.t

        /* minimum and maximum */
        OP      \sew, \lmul, vminu.vx v24, v8, s2
        OP      \sew, \lmul, vmin.vv v24, v8, v16, v0.t
        OP      \sew, \lmul, vmaxu.vv v24, v8, v16
        OP      \sew, \lmul, vmax.vx v24, v16, s3, v0.t

        /* multiply, divide */
        OP      \sew, \lmul, vmul.vv v24, v8, v16, v0.t
        OP      \sew, \lmul, vmul.vx v24, v16, s2
        .if \sew < 64
        OP      \sew, \lmul, vmulh.vv v24, v8, v16
        OP      \sew, \lmul, vmulhu.vx v24, v8, s2, v0.t
        OP      \sew, \lmul, vmulhsu.vv v24, v16, v8, v0.t
        .endif
        OP      \sew, \lmul, vdivu.vv v24, v8, v16
        OP      \sew, \lmul, vdiv.vx v24, v8, s3, v0.t
        OP      \sew, \lmul, vdiv.vv v24, v16, v8
        OP      \sew, \lmul, vremu.vx v24, v16, s2
        OP      \sew, \lmul, vrem.vv v24, v8, v16, v0.t

        /* multiply-add reads the destination */
        OP      \sew, \lmul, vmacc.vv v24, v8, v16, v0.t
        OP      \sew, \lmul, vnmsac.vx v24, s2, v16
        OP      \sew, \lmul, vmadd.vv v24, v16, v8
        OP      \sew, \lmul, vnmsub.vx v24, s3, v8, v0.t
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

        KEEP_AREA 131072

        .data
        .balign 64
operands:
        .zero   1536
