/* ==========================================================================
 * vec_overlap_v0empty.S : v0 read as data where no element is written
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* A masked instruction that reads v0 as data runs with vl 0, with vstart
   equal to vl, and with vl ending in the first group. A younger
   instruction then reads v0 at the data width, and every register is kept.
   RVV 1.0 reserves these encodings, because v0 is read at two widths. */

        .macro  SETVL sew, lmul, vl, vstart
        li      t0, \vl
        vsetvli zero, t0, e\sew, m\lmul, tu, mu
        .if     \vstart
        li      t0, \vstart
        csrw    vstart, t0
        .endif
        .endm

        .macro  ADD sew, lmul, vl, vstart
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v6, v6, 1
        SETVL   \sew, \lmul, \vl, \vstart
        vadd.vv v4, v0, v6, v0.t
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v8, v0, 1
        KEEP_ALL
        .endm

        .macro  MACC sew, lmul, vl, vstart
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v6, v6, 1
        SETVL   \sew, \lmul, \vl, \vstart
        vmacc.vv v4, v6, v0, v0.t
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v8, v0, 1
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        ADD     16, 1, 0, 0
        ADD     16, 1, 16, 16
        ADD     16, 1, 5, 0
        ADD     32, 2, 0, 0
        ADD     32, 2, 20, 20
        MACC    16, 1, 0, 0
        MACC    16, 1, 25, 25
        MACC    64, 2, 3, 0

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 8 * 2048
