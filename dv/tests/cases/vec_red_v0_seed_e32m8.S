/* ==========================================================================
 * vec_red_v0_seed_e32m8.S : masked vwredsum into v0, vs1 in vs2, e32, m8
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* A masked vwredsum into v0 whose vs1 lies in its vs2 group converts vs1
   to 2 x SEW for the seed and back behind the first steps, and v0 to the
   destination width behind the last one. Every register starts at EEW 64,
   and vsetvli x0, x0 halves the ratio, so vl stays 64 at e32, m8. */

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        KEEP_INIT

        RANDOM_VREGS
        vsetvli x0, x0, e32, m8, tu, ma
        vwredsum.vs v0, v24, v25, v0.t
        csrr    s4, vstart
        sd      s4, 0(s11)
        addi    s11, s11, 64
        KEEP_ALL

        KEEP_CHECK
        li      a0, 0
        ret

        KEEP_AREA 33 * 64
