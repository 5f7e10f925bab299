/* ==========================================================================
 * vec_slide_war.S : slide sources held against younger writers
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Each case runs three instructions back to back: an older reduction or
   divide that writes part of the slide's destination, the slide, and a
   younger vmax.vx or vmul.vx that overwrites the slide's source. The slide
   waits for the older writer after its first groups, and its later groups
   must still read the old source. All registers are refilled and written
   at SEW before each case and kept after it. */

        .macro  SETUP sew
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, x0, e\sew, m8, tu, mu
        vadd.vi v8, v8, 1
        vadd.vi v16, v16, 1
        vadd.vi v24, v24, 1
        vsetvli t0, x0, e\sew, m1, tu, mu
        vadd.vi v6, v6, 1
        .endm

        .macro  CASE sew, lmul, older, slide, younger
        SETUP   \sew
        li      t0, 512
        vsetvli t3, t0, e\sew, m\lmul, tu, mu
        \older
        \slide
        \younger
        KEEP_ALL
        .endm

/* older writer on the reduction or divide path, younger on the ALU or MAC */
        .macro  PAIRS sew, lmul, vd, vs, vy, vr, vrs, slide
        CASE    \sew, \lmul, "vredxor.vs v\vr, v\vrs, v6, v0.t", "\slide", "vmax.vx v\vs, v\vy, a6"
        CASE    \sew, \lmul, "vredxor.vs v\vr, v\vrs, v6, v0.t", "\slide", "vmul.vx v\vs, v\vy, a6"
        CASE    \sew, \lmul, "vdivu.vx v\vd, v\vrs, a7", "\slide", "vmax.vx v\vs, v\vy, a6"
        CASE    \sew, \lmul, "vdivu.vx v\vd, v\vrs, a7", "\slide", "vmul.vx v\vs, v\vy, a6"
        .endm

        .macro  SETTING sew, lmul, vd, vs, vy, vr, vrs, ioff, xoff
        li      a5, \xoff
        PAIRS   \sew, \lmul, \vd, \vs, \vy, \vr, \vrs, "vslideup.vi v\vd, v\vs, \ioff, v0.t"
        PAIRS   \sew, \lmul, \vd, \vs, \vy, \vr, \vrs, "vslideup.vx v\vd, v\vs, a5"
        PAIRS   \sew, \lmul, \vd, \vs, \vy, \vr, \vrs, "vslidedown.vi v\vd, v\vs, \ioff, v0.t"
        PAIRS   \sew, \lmul, \vd, \vs, \vy, \vr, \vrs, "vslidedown.vx v\vd, v\vs, a5"
        PAIRS   \sew, \lmul, \vd, \vs, \vy, \vr, \vrs, "vslide1up.vx v\vd, v\vs, a4, v0.t"
        PAIRS   \sew, \lmul, \vd, \vs, \vy, \vr, \vrs, "vslide1down.vx v\vd, v\vs, a4"
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT
        li      a6, 0x5a5a5a5a5a5a5a5a
        li      a4, 0x3c96a5e10f7b2d48
        li      a7, 7

        /* ------------------------------------------------------------ settings */
        SETTING 16, 4, 20, 8, 12, 21, 28, 28, 37
        SETTING 32, 2, 20, 8, 12, 21, 28, 5, 11
        SETTING 8, 8, 16, 8, 24, 17, 24, 29, 40

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 72 * 2048
