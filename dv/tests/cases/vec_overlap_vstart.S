/* ==========================================================================
 * vec_overlap_vstart.S : overlaps in two layouts started above element 0
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* The first element group of each case is above 0, on the ALU port (one
   micro-operation per destination group) and on the MAC port (one per
   source group). A younger instruction then reads the overlapped register
   at its new width, and every register is kept. */

        .macro  SETVL sew, lmul, vl, vstart
        li      t0, \vl
        vsetvli zero, t0, e\sew, m\lmul, tu, mu
        li      t0, \vstart
        csrw    vstart, t0
        .endm

        .macro  SETUP
        RANDOM_VREGS
        RANDOM_MASK
        .endm

        .macro  YOUNGER64
        vsetvli t0, x0, e64, m8, tu, mu
        vadd.vi v16, v8, 1
        KEEP_ALL
        .endm

        /* ------------------------------------------------------------ MAC widening */
        .macro  WMUL op, vl, vstart
        SETUP
        vsetvli t0, x0, e32, m4, tu, mu
        vadd.vi v12, v12, 1
        vadd.vi v20, v20, 3
        SETVL   32, 4, \vl, \vstart
        \op     v8, v12, v20
        YOUNGER64
        .endm

        .macro  WMUL_MASKED vl, vstart
        SETUP
        vsetvli t0, x0, e32, m4, tu, mu
        vadd.vi v12, v12, 1
        SETVL   32, 4, \vl, \vstart
        vwmulsu.vv v8, v12, v12, v0.t
        YOUNGER64
        .endm

        /* ------------------------------------------------------------ ALU widening */
        .macro  WADD vl, vstart
        SETUP
        vsetvli t0, x0, e32, m4, tu, mu
        vadd.vi v12, v12, 1
        SETVL   32, 4, \vl, \vstart
        vwadd.vv v8, v12, v20
        YOUNGER64
        .endm

        /* ------------------------------------------------------------ extensions */
        .macro  EXT op, src, srcsew, srclmul, vl, vstart
        SETUP
        vsetvli t0, x0, e\srcsew, m\srclmul, tu, mu
        vadd.vi v\src, v\src, 1
        SETVL   64, 8, \vl, \vstart
        \op     v8, v\src
        YOUNGER64
        .endm

        .macro  SEXT2_E16 vl, vstart
        SETUP
        vsetvli t0, x0, e8, m1, tu, mu
        vadd.vi v5, v5, 1
        SETVL   16, 2, \vl, \vstart
        vsext.vf2 v4, v5, v0.t
        vsetvli t0, x0, e16, m2, tu, mu
        vadd.vi v6, v4, 1
        KEEP_ALL
        .endm

        /* ------------------------------------------------------------ mask result and narrowing */
        .macro  MSEQ vl, vstart
        SETUP
        vsetvli t0, x0, e8, m2, tu, mu
        vadd.vi v8, v8, 1
        vmv.v.v v12, v8
        vadd.vi v12, v12, 1, v0.t
        SETVL   8, 2, \vl, \vstart
        vmseq.vv v8, v8, v12
        vsetvli t0, x0, e8, m8, tu, mu
        vmnand.mm v1, v8, v8
        KEEP_ALL
        .endm

        .macro  NSRL vl, vstart
        SETUP
        vsetvli t0, x0, e32, m4, tu, mu
        vadd.vi v4, v4, 1
        SETVL   16, 2, \vl, \vstart
        vnsrl.wi v4, v4, 3
        vsetvli t0, x0, e16, m2, tu, mu
        vadd.vi v12, v4, 1
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        WMUL    vwmul.vv, 60, 16
        WMUL    vwmulu.vv, 60, 16
        WMUL    vwmul.vv, 64, 16
        WMUL    vwmulu.vv, 64, 56
        WMUL    vwmul.vv, 47, 33
        WMUL_MASKED 61, 24

        WADD    60, 16
        WADD    64, 40

        EXT     vzext.vf4, 14, 16, 2, 64, 32
        EXT     vzext.vf4, 14, 16, 2, 60, 32
        EXT     vsext.vf4, 14, 16, 2, 63, 52
        EXT     vzext.vf8, 15, 8, 1, 64, 16
        EXT     vzext.vf8, 15, 8, 1, 60, 40
        EXT     vzext.vf2, 12, 32, 4, 60, 24
        EXT     vsext.vf2, 12, 32, 4, 64, 56
        SEXT2_E16 50, 20

        MSEQ    60, 40
        MSEQ    100, 33
        NSRL    30, 9
        NSRL    32, 17

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 20 * 2048
