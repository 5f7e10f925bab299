/* ==========================================================================
 * vec_slide_release_probe.S : slide sources held against younger writers
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Each case reloads v8..v31 and v0, then runs an older writer of the
   slide's destination, the slide, and a younger writer of its source. */
        .macro  CASE older:req, slide:req, younger:req
        la      a2, operands
        vl8re16.v v8, (a2)
        addi    a2, a2, 512
        vl8re16.v v16, (a2)
        addi    a2, a2, 512
        vl8re16.v v24, (a2)
        addi    a2, a2, 512
        vsetvli t0, x0, e8, m8, tu, mu
        vlm.v   v0, (a2)
        li      t0, 512
        vsetvli t3, t0, e16, m4, tu, mu
        \older
        \slide
        \younger
        KEEP    v8, 8
        KEEP    v16, 8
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
        li      t3, 200
1:      mul     t0, t0, t1
        add     t0, t0, t2
        sd      t0, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 1b

        li      a5, 0x7e57
        li      a6, 0x5a5a5a5a5a5a5a5a

        /* ------------------------------------------------------------ slides */
        CASE    "vredxor.vs v21, v28, v6, v0.t", "vslideup.vi v20, v8, 28, v0.t", "vmax.vx v8, v12, a6"
        CASE    "vredxor.vs v21, v28, v6, v0.t", "vslidedown.vi v20, v8, 5, v0.t", "vmax.vx v8, v12, a6"
        CASE    "vredxor.vs v21, v28, v6, v0.t", "vslide1up.vx v20, v8, a5, v0.t", "vmax.vx v8, v12, a6"
        CASE    "vredxor.vs v21, v28, v6, v0.t", "vslide1down.vx v20, v8, a5, v0.t", "vmax.vx v8, v12, a6"
        CASE    "vdivu.vv v20, v16, v28", "vslidedown.vi v20, v8, 5", "vmul.vx v8, v12, a6"
        CASE    "vdivu.vv v20, v16, v28", "vslideup.vi v20, v8, 28", "vmul.vx v8, v12, a6"
        KEEP_CHECK

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 12288

        .data
        .balign 64
operands:
        .zero   1600
