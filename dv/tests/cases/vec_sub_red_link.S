/* ==========================================================================
 * vec_sub_red_link.S : tail-linked reductions behind two older reductions
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Two reductions fill both ALU slots, and a third reduction behind them
   takes a reshuffle of its vd after its accumulation steps: a masked one
   into v0, or vwredsum with vd in its vs2 group. The reshuffle is
   allocated before that reduction, while the older ones still wait for
   their final steps. Every case starts from the same registers, at e16,
   m8 and vl 239, and keeps vstart and all 32 registers afterwards. */

        .macro  SCALAR reg
        sd      \reg, 0(s11)
        addi    s11, s11, 64
        .endm

        .macro  CASE low_vd, mid_op, mid_vd, last_op, last_vd, last_vs1, last_m, nop=0
        RANDOM_VREGS
        .if     \nop
        nop
        .endif
        li      t0, 239
        vsetvli a1, t0, e16, m8, ta, mu
        vmulh.vx v0, v24, t2
        vxor.vv v16, v0, v16
        vadd.vv v0, v24, v16
        vredminu.vs v\low_vd, v0, v21
        \mid_op\().vs v\mid_vd, v16, v15, v0.t
        OPM     \last_m, \last_op\().vs v\last_vd, v16, v\last_vs1
        csrr    s4, vstart
        SCALAR  s4
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        KEEP_INIT

        /* ------------------------------------------------------------ masked reduction into v0 */
        CASE    7, vwredsum, 2, vredmaxu, 0, 1, 1
        CASE    7, vwredsum, 10, vredmaxu, 0, 1, 1
        CASE    9, vwredsum, 2, vredmaxu, 0, 1, 1
        CASE    1, vwredsum, 2, vredmaxu, 0, 1, 1
        CASE    7, vredsum, 2, vredmaxu, 0, 1, 1
        CASE    7, vwredsum, 2, vredsum, 0, 1, 1
        CASE    7, vwredsum, 2, vredmaxu, 0, 1, 1, 1
        CASE    7, vwredsum, 2, vwredsum, 0, 15, 1

        /* ------------------------------------------------------------ no tail link or no conversion */
        CASE    7, vwredsum, 2, vredmaxu, 0, 1, 0
        CASE    7, vwredsum, 2, vredmaxu, 9, 1, 1
        CASE    7, vwredsum, 2, vredmaxu, 0, 9, 1

        /* ------------------------------------------------------------ vwredsum with vd in its vs2 group */
        CASE    7, vwredsum, 2, vwredsum, 16, 15, 0
        CASE    7, vwredsum, 2, vwredsumu, 16, 15, 1
        CASE    7, vwredsum, 2, vwredsum, 23, 15, 1

        KEEP_CHECK
        li      a0, 0
        ret

        KEEP_AREA 14 * 33 * 64
