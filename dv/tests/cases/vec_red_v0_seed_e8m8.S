/* ==========================================================================
 * vec_red_v0_seed_e8m8.S : masked vwredsumu into v0, vs1 in vs2, e8, m8
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* A masked vwredsum into v0 whose vs1 lies in its vs2 group converts vs1
   to 2 x SEW for the seed and back behind the first steps, and v0 to the
   destination width behind the last one. Every register starts at EEW 64,
   and vsetvli x0, x0 keeps vl at 64 with the ratio divided by eight, so
   the two steps read only the first register of vs2 at e8, m8. */

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        KEEP_INIT

        RANDOM_VREGS
        vsetvli x0, x0, e8, m8, tu, ma
        vwredsumu.vs v0, v24, v26, v0.t
        csrr    s4, vstart
        sd      s4, 0(s11)
        addi    s11, s11, 64
        KEEP_ALL

        KEEP_CHECK
        li      a0, 0
        ret

        KEEP_AREA 33 * 64
