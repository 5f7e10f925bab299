/* ==========================================================================
 * vec_sub_pairs_int.S : integer forms that ran at few pairs, at all 16
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every pair runs with vl five below VLMAX under one of the four tail and
   mask policies, each SEW and each LMUL meeting all four, and vxrm steps
   with the pair. Half of the forms run masked, the halves swapping from one
   pair to the next, as in vec_sub_pairs with other forms. */

        .macro  SETUP sew, lmul, tail, mask, rm
        li      t0, (512 / \sew) * \lmul - 5
        vsetvli s4, t0, e\sew, m\lmul, \tail, \mask
        li      t1, \rm
        csrw    vxrm, t1
        csrw    vxsat, zero
        .endm

        .macro  PAIR sew, lmul, tail, mask, rm, m
        SETUP   \sew, \lmul, \tail, \mask, \rm
        OPM     \m, vsrl.vv v8, v16, v24
        KEEP    v8, \lmul
        OPM     1-\m, vmin.vx v8, v24, s6
        KEEP    v8, \lmul
        START   3
        OPM     \m, vrem.vx v8, v16, s7
        KEEP    v8, \lmul
        OPM     1-\m, vnmsub.vv v8, v24, v16
        KEEP    v8, \lmul
        OPM     \m, vand.vv v8, v16, v24
        KEEP    v8, \lmul
        START   1
        OPM     1-\m, vsaddu.vi v8, v24, 11
        KEEP    v8, \lmul
        vadc.vxm v8, v16, s6, v0
        KEEP    v8, \lmul
        csrr    t2, vxsat
        sd      t2, 0(s11)
        addi    s11, s11, 64
        START   6
        vmor.mm v1, v2, v0
        KEEP    v1
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, zero, e8, m8, tu, mu
        li      t1, 0x71
        vmsltu.vx v2, v16, t1
        KEEP_INIT
        li      s6, 0x2b8e47d0f5a3c196
        li      s7, 0xffffffffffffff83

        /* ------------------------------------------------------------ SEW and LMUL, policies in a Latin square */
        PAIR_SQUARE

        KEEP_CHECK
        li      a0, 0
        ret

/* 16 pairs of seven results of LMUL registers and two one-register slots */
        KEEP_AREA (7 * 4 * 15 + 16 * 2) * 64
