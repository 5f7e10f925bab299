/* ==========================================================================
 * vec_sub_forms.S : rarely used integer forms at every SEW and LMUL
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every combination of SEW and LMUL runs with vl three below VLMAX, so
   every result has a tail, and under one of the four tail and mask
   policies, chosen so that each SEW and each LMUL meets all four. The
   destination group v8 (v1 for mask results) keeps the previous result
   where an element is inactive, in the tail or below vstart, and every
   result goes to its own slot of the result area. */

        .macro  SETUP sew, lmul, tail, mask
        li      t0, (512 / \sew) * \lmul - 3
        vsetvli s4, t0, e\sew, m\lmul, \tail, \mask
        .endm

        .macro  SINGLE sew, lmul
        vor.vx  v8, v16, s6
        KEEP    v8, \lmul
        vor.vx  v8, v24, s6, v0.t
        KEEP    v8, \lmul
        START   5
        vor.vx  v8, v16, s6, v0.t
        KEEP    v8, \lmul
        vmacc.vx v8, s6, v16, v0.t
        KEEP    v8, \lmul
        vmadd.vx v8, s6, v24
        KEEP    v8, \lmul
        vmaxu.vx v8, v16, s6, v0.t
        KEEP    v8, \lmul
        vsll.vx v8, v24, s7, v0.t
        KEEP    v8, \lmul
        START   1
        vxor.vx v8, v16, s6
        KEEP    v8, \lmul
        vor.vi  v8, v24, -9, v0.t
        KEEP    v8, \lmul
        vsrl.vi v8, v16, 3, v0.t
        KEEP    v8, \lmul
        .if     \sew < 64
        vmulh.vx v8, v16, s6, v0.t
        KEEP    v8, \lmul
        START   2
        vmulhsu.vx v8, v24, s6
        KEEP    v8, \lmul
        vmulhu.vx v8, v16, s6
        KEEP    v8, \lmul
        .endif
        .endm

        .macro  MASKS
        vmsle.vi v1, v16, -3, v0.t
        KEEP    v1
        START   2
        vmsle.vi v1, v24, 7
        KEEP    v1
        vmadc.vx v1, v16, s6
        KEEP    v1
        vmadc.vxm v1, v24, s6, v0
        KEEP    v1
        vmadc.vim v1, v16, -1, v0
        KEEP    v1
        vmsbc.vvm v1, v16, v24, v0
        KEEP    v1
        vmsbc.vx v1, v24, s6
        KEEP    v1
        vmseq.vx v1, v16, s6, v0.t
        KEEP    v1
        vmsgtu.vi v1, v24, 5, v0.t
        KEEP    v1
        START   3
        vmsle.vx v1, v16, s6, v0.t
        KEEP    v1
        vmnand.mm v1, v2, v0
        KEEP    v1
        vmxor.mm v1, v1, v0
        KEEP    v1
        .endm

        .macro  WIDE lmul
        vwmaccu.vv v8, v24, v16, v0.t
        KEEP    v8, 2 * \lmul
        START   3
        vwmaccsu.vv v8, v24, v16
        KEEP    v8, 2 * \lmul
        vwsubu.vx v8, v16, s6, v0.t
        KEEP    v8, 2 * \lmul
        vwmul.vx v8, v24, s6
        KEEP    v8, 2 * \lmul
        vwadd.wv v8, v16, v24, v0.t
        KEEP    v8, 2 * \lmul
        START   4
        vwsub.vv v8, v16, v24, v0.t
        KEEP    v8, 2 * \lmul
        .endm

        .macro  COMBO sew, lmul, tail, mask
        SETUP   \sew, \lmul, \tail, \mask
        SINGLE  \sew, \lmul
        MASKS
        .if     \sew < 64 && \lmul < 8
        WIDE    \lmul
        .endif
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, zero, e8, m8, tu, mu
        li      t1, 0x3c
        vmsltu.vx v2, v16, t1
        KEEP_INIT
        li      s6, 0x9b7f31e4c2a5d60f
        li      s7, 13

        /* ------------------------------------------------------------ SEW and LMUL, policies in a Latin square */
        COMBO   8, 1, tu, mu
        COMBO   8, 2, ta, mu
        COMBO   8, 4, tu, ma
        COMBO   8, 8, ta, ma
        COMBO   16, 1, ta, mu
        COMBO   16, 2, tu, ma
        COMBO   16, 4, ta, ma
        COMBO   16, 8, tu, mu
        COMBO   32, 1, tu, ma
        COMBO   32, 2, ta, ma
        COMBO   32, 4, tu, mu
        COMBO   32, 8, ta, mu
        COMBO   64, 1, ta, ma
        COMBO   64, 2, tu, mu
        COMBO   64, 4, ta, mu
        COMBO   64, 8, tu, ma

        KEEP_CHECK
        li      a0, 0
        ret

/* 16 combinations of 10 to 13 single-width results of LMUL registers, 12
   mask results of one register and, for nine of them, six widening
   results of twice LMUL registers */
        KEEP_AREA (3 * 13 * 15 + 10 * 15 + 16 * 12 + 3 * 6 * 14) * 64
