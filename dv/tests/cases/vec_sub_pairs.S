/* ==========================================================================
 * vec_sub_pairs.S : forms that ran at few SEW and LMUL pairs, at all 16
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every pair runs with vl five below VLMAX under one of the four tail and
   mask policies, each SEW and each LMUL meeting all four, and vxrm steps
   with the pair. Half of the forms run masked, the halves swapping from one
   pair to the next. */

        .macro  SETUP sew, lmul, tail, mask, rm
        li      t0, (512 / \sew) * \lmul - 5
        vsetvli s4, t0, e\sew, m\lmul, \tail, \mask
        li      t1, \rm
        csrw    vxrm, t1
        csrw    vxsat, zero
        .endm

        .macro  PAIR sew, lmul, tail, mask, rm, m
        SETUP   \sew, \lmul, \tail, \mask, \rm
        OPM     \m, vssrl.vx v8, v16, s7
        KEEP    v8, \lmul
        OPM     1-\m, vssub.vx v8, v24, s6
        KEEP    v8, \lmul
        START   3
        OPM     \m, vsadd.vv v8, v16, v24
        KEEP    v8, \lmul
        OPM     1-\m, vminu.vv v8, v24, v16
        KEEP    v8, \lmul
        OPM     \m, vmax.vv v8, v16, v24
        KEEP    v8, \lmul
        START   1
        vsbc.vvm v8, v24, v16, v0
        KEEP    v8, \lmul
        csrr    t2, vxsat
        sd      t2, 0(s11)
        addi    s11, s11, 64
        OPM     1-\m, vmsne.vi v1, v16, -4
        KEEP    v1
        START   2
        OPM     \m, vmsltu.vx v1, v24, s6
        KEEP    v1
        vmnor.mm v1, v2, v0
        KEEP    v1
        START   6
        vmandn.mm v1, v0, v2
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
        li      s6, 0x4f1d7a3bc2e6905d
        li      s7, 0x000000000000002b

        /* ------------------------------------------------------------ SEW and LMUL, policies in a Latin square */
        PAIR_SQUARE

        KEEP_CHECK
        li      a0, 0
        ret

/* 16 pairs of six results of LMUL registers and five one-register slots */
        KEEP_AREA (6 * 4 * 15 + 16 * 5) * 64
