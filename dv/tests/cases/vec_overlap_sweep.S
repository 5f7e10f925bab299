/* ==========================================================================
 * vec_overlap_sweep.S : legal overlaps in two layouts at every SEW and LMUL
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* v8 to v31 are loaded at EEW 64 and, in the second form of each case,
   written again at the width the instruction reads them. vl stops short
   of VLMAX and v0 holds a mask, so tail and masked-off elements must keep
   their bytes. */

        .macro  RELOAD
        vsetvli t0, x0, e64, m8, tu, mu
        la      a2, operands
        vle64.v v8, (a2)
        addi    a2, a2, 512
        vle64.v v16, (a2)
        addi    a2, a2, 512
        vle64.v v24, (a2)
        vsetvli t0, x0, e8, m1, tu, mu
        la      a2, mask_bits
        vle8.v  v0, (a2)
        .endm

/* rewrites v8 to v31 at EEW sew */
        .macro  REWRITE sew
        vsetvli t0, x0, e\sew, m8, tu, mu
        vadd.vi v8, v8, 1
        vadd.vi v16, v16, 3
        vadd.vi v24, v24, -2
        .endm

/* vl at the VLMAX of sew and lmul less \short */
        .macro  SETVL sew, lmul, short
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        addi    t0, t0, -\short
        vsetvli zero, t0, e\sew, m\lmul, tu, mu
        .endm

/* One case each; register numbers are computed by the caller. */
        .macro  CASE_WIDEN sew, lmul, top, top2, wide
        RELOAD
        REWRITE \sew
        SETVL   \sew, \lmul, 3
        vwadd.vv v8, v\top, v24
        KEEP    v8, \wide
        RELOAD
        SETVL   \sew, \lmul, 0
        vwaddu.vv v8, v\top, v\top, v0.t
        KEEP    v8, \wide
        RELOAD
        REWRITE \sew
        SETVL   \sew, \lmul, 1
        vwmul.vv v16, v24, v\top2
        KEEP    v16, \wide
        .endm

        .macro  CASE_EXT2 sew, lmul, top, top2, half
        RELOAD
        REWRITE \half
        SETVL   \sew, \lmul, 2
        vzext.vf2 v8, v\top
        KEEP    v8, \lmul
        RELOAD
        SETVL   \sew, \lmul, 0
        vsext.vf2 v16, v\top2, v0.t
        KEEP    v16, \lmul
        .endm

        .macro  CASE_EXT4 sew, lmul, top
        RELOAD
        SETVL   \sew, \lmul, 5
        vsext.vf4 v8, v\top
        KEEP    v8, \lmul
        .endm

        .macro  CASE_MASK sew, lmul
        RELOAD
        REWRITE \sew
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vmv.v.v v16, v8
        vadd.vi v16, v16, 1
        SETVL   \sew, \lmul, 5
        vmseq.vv v8, v8, v16
        KEEP    v8
        RELOAD
        SETVL   \sew, \lmul, 2
        vmsltu.vv v16, v24, v16, v0.t
        KEEP    v16
        .endm

        .macro  CASE_WRED sew, lmul, last
        RELOAD
        REWRITE \sew
        SETVL   \sew, \lmul, 3
        vwredsum.vs v\last, v8, v24
        KEEP    v8, \lmul
        RELOAD
        SETVL   \sew, \lmul, 0
        vwredsumu.vs v16, v16, v24, v0.t
        KEEP    v16, \lmul
        .endm

        .macro  CASE_NARROW sew, lmul, wide, twice
        RELOAD
        REWRITE \wide
        SETVL   \sew, \lmul, 3
        vnsrl.wi v8, v8, 3
        KEEP    v8, \twice
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        /* ------------------------------------------------------------ operands and mask */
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
        la      a2, mask_bits
        li      t0, 0x6d3c5a9ef00f36c9
        li      t3, 8
2:      sd      t0, 0(a2)
        slli    t1, t0, 7
        srli    t0, t0, 57
        or      t0, t0, t1
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 2b

        /* ------------------------------------------------------------ widening, source in the top of vd */
        .irp    sew, 8, 16, 32
        CASE_WIDEN \sew, 1, 9, 17, 2
        CASE_WIDEN \sew, 2, 10, 18, 4
        CASE_WIDEN \sew, 4, 12, 20, 8
        .endr

        /* ------------------------------------------------------------ extension, source in the top of vd */
        CASE_EXT2 16, 2, 9, 17, 8
        CASE_EXT2 16, 4, 10, 18, 8
        CASE_EXT2 16, 8, 12, 20, 8
        CASE_EXT2 32, 2, 9, 17, 16
        CASE_EXT2 32, 4, 10, 18, 16
        CASE_EXT2 32, 8, 12, 20, 16
        CASE_EXT2 64, 2, 9, 17, 32
        CASE_EXT2 64, 4, 10, 18, 32
        CASE_EXT2 64, 8, 12, 20, 32
        CASE_EXT4 32, 4, 11
        CASE_EXT4 32, 8, 14
        CASE_EXT4 64, 4, 11
        CASE_EXT4 64, 8, 14
        RELOAD
        REWRITE 8
        SETVL   64, 8, 9
        vzext.vf8 v8, v15, v0.t
        KEEP    v8, 8

        /* ------------------------------------------------------------ mask result onto the low part of a source */
        .irp    sew, 8, 16, 32, 64
        .irp    lmul, 1, 2, 4, 8
        CASE_MASK \sew, \lmul
        .endr
        .endr

        /* ------------------------------------------------------------ vstart above 0 */
        RELOAD
        REWRITE 8
        SETVL   8, 8, 3
        csrwi   vstart, 29
        vmseq.vv v8, v8, v24
        KEEP    v8
        RELOAD
        SETVL   16, 2, 1
        csrwi   vstart, 7
        vwadd.vv v8, v10, v24, v0.t
        KEEP    v8, 4

        /* ------------------------------------------------------------ vwredsum with vd in its vs2 group */
        .irp    sew, 8, 16, 32
        CASE_WRED \sew, 1, 8
        CASE_WRED \sew, 2, 9
        CASE_WRED \sew, 4, 11
        CASE_WRED \sew, 8, 15
        .endr

        /* ------------------------------------------------------------ narrowing onto its own source */
        .irp    lmul, 1, 2, 4
        CASE_NARROW 8, \lmul, 16, 2 * \lmul
        CASE_NARROW 16, \lmul, 32, 2 * \lmul
        CASE_NARROW 32, \lmul, 64, 2 * \lmul
        .endr

        KEEP_CHECK

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 65536

        .data
        .balign 64
operands:
        .zero   1536
mask_bits:
        .zero   64
