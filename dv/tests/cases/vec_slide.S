/* ==========================================================================
 * vec_slide.S : slides up and down, .vx and .vi, at every SEW and LMUL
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
        vsetvli s8, x0, e\sew, m\lmul, tu, mu
        addi    s4, s8, -3
        addi    s6, s8, -1
        addi    s7, s8, -5
        vsetvli zero, s4, e\sew, m\lmul, tu, mu

        /* up: offsets zero, small, past vl and huge */
        OP      \sew, \lmul, vslideup.vi v24, v8, 0
        OP      \sew, \lmul, vslideup.vi v24, v8, 3, v0.t
        OP      \sew, \lmul, vslideup.vi v24, v16, 31
        OP      \sew, \lmul, vslideup.vx v24, v8, s5, v0.t
        OP      \sew, \lmul, vslideup.vx v24, v16, s6
        OP      \sew, \lmul, vslideup.vx v24, v8, s9

        /* down: offsets reaching past vl, past VLMAX and huge */
        OP      \sew, \lmul, vslidedown.vi v24, v8, 1
        OP      \sew, \lmul, vslidedown.vi v24, v16, 17, v0.t
        OP      \sew, \lmul, vslidedown.vi v24, v8, 31
        OP      \sew, \lmul, vslidedown.vx v24, v8, s5, v0.t
        OP      \sew, \lmul, vslidedown.vx v24, v16, s7
        OP      \sew, \lmul, vslidedown.vx v24, v8, s8
        OP      \sew, \lmul, vslidedown.vx v24, v16, s9, v0.t

        /* one element in from a scalar */
        OP      \sew, \lmul, vslide1up.vx v24, v8, s2
        OP      \sew, \lmul, vslide1up.vx v24, v16, s3, v0.t
        OP      \sew, \lmul, vslide1down.vx v24, v8, s3
        OP      \sew, \lmul, vslide1down.vx v24, v16, s2, v0.t

        /* slide-down may write its own source */
        FRESH   \sew, \lmul
        vmv\lmul\()r.v v24, v8
        vslidedown.vi v24, v24, 2, v0.t
        KEEP    v24, \lmul

        /* a short vl leaves the tail of a full-length source alone */
        mv      s10, s4
        li      s4, 2
        OP      \sew, \lmul, vslideup.vi v24, v8, 1
        OP      \sew, \lmul, vslide1down.vx v24, v16, s2
        mv      s4, s10
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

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
        li      s5, 7
        li      s9, -1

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

        KEEP_AREA 76800

        .data
        .balign 64
operands:
        .zero   1536
