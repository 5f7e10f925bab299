/* ==========================================================================
 * vec_overlap_layout.S : legal overlaps that read one register in two layouts
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every register is reloaded at EEW 64 before each case, so the instruction
   reads it at another width. vl is below VLMAX and v2 holds the mask, so
   tail and masked-off elements must keep their bytes. */

        .macro  RELOAD
        vsetvli t0, x0, e64, m8, tu, mu
        la      a2, operands
        vle64.v v0, (a2)
        vle64.v v8, (a2)
        addi    a2, a2, 512
        vle64.v v16, (a2)
        vle64.v v24, (a2)
        .endm

/* v0 as the mask, from the mask pattern in v2 */
        .macro  MASK
        vsetvli t0, x0, e8, m1, tu, mu
        vmv.v.v v0, v2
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
        li      t3, 128
1:      mul     t0, t0, t1
        add     t0, t0, t2
        sd      t0, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 1b

        /* ------------------------------------------------------------ widening, source in the top of vd */
        .irp    sew, 8, 16, 32
        RELOAD
        MASK
        li      t0, 500 / \sew
        vsetvli zero, t0, e\sew, m1, tu, mu
        vwadd.vv v4, v6, v5, v0.t
        KEEP    v4, 2
        RELOAD
        li      t0, 500 / \sew
        vsetvli zero, t0, e\sew, m1, tu, mu
        vwmulu.vv v4, v5, v7
        KEEP    v4, 2
        .endr

        /* ------------------------------------------------------------ extension, source in the top of vd */
        .irp    sew, 16, 32, 64
        RELOAD
        MASK
        li      t0, 1000 / \sew
        vsetvli zero, t0, e\sew, m2, tu, mu
        vzext.vf2 v4, v5, v0.t
        KEEP    v4, 2
        .endr
        RELOAD
        li      t0, 30
        vsetvli zero, t0, e64, m4, tu, mu
        vsext.vf4 v4, v7
        KEEP    v4, 4

        /* ------------------------------------------------------------ mask result onto the low part of a source */
        .irp    sew, 8, 16, 32, 64
        RELOAD
        li      t0, 1000 / \sew
        vsetvli zero, t0, e\sew, m2, tu, mu
        vmseq.vv v8, v8, v16
        KEEP    v8, 2
        RELOAD
        MASK
        li      t0, 1000 / \sew
        vsetvli zero, t0, e\sew, m2, tu, mu
        vmsltu.vv v8, v8, v10, v0.t
        KEEP    v8, 2
        RELOAD
        li      t0, 2000 / \sew
        vsetvli zero, t0, e\sew, m4, tu, mu
        vmadc.vv v12, v12, v16
        KEEP    v12, 4
        .endr

        KEEP_CHECK

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 8192

        .data
        .balign 64
operands:
        .zero   1024
