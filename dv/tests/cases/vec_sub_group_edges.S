/* ==========================================================================
 * vec_sub_group_edges.S : exempt and fractional cases of the group rules
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Mask results and reductions may write v0 under a mask, and vmadc and
   vmsbc may write the v0 that holds their carry. An extension whose source
   group is less than one register may not overlap its destination at all,
   and vmsbf, vmsif and vmsof may not write v0 under a mask, as RVV 1.0
   gives. Traps are checked as in vec_sub_group_rules. */

        .macro  TRAP text:vararg
        addi    s9, s9, 1
        \text
        bne     s9, s10, trap_missing
        .endm

        .macro  LEGAL text:vararg
        \text
        bne     s9, s10, trap_extra
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s8, ra
        li      s9, 0
        li      s10, 0
        la      s7, trap_log
        la      t0, trap_entry
        csrw    mtvec, t0
        KEEP_INIT
        RANDOM_VREGS
        RANDOM_MASK
        li      s6, 0x3d9a5e17c4b2f068

        /* ------------------------------------------------------------ v0 written under a mask */
        vsetvli t0, zero, e16, m2, tu, mu
        LEGAL   vmseq.vv v0, v8, v16, v0.t
        KEEP    v0
        RANDOM_MASK
        li      t0, 90
        vsetvli t0, t0, e32, m4, tu, ma
        LEGAL   vmsltu.vx v0, v8, s6, v0.t
        KEEP    v0
        RANDOM_MASK
        vsetvli t0, zero, e8, m1, tu, mu
        LEGAL   vmadc.vvm v0, v8, v16, v0
        KEEP    v0
        RANDOM_MASK
        vsetvli t0, zero, e64, m8, tu, mu
        LEGAL   vmsbc.vxm v0, v8, s6, v0
        KEEP    v0
        RANDOM_MASK

        /* ------------------------------------------------------------ mask scans and viota into v0 under a mask */
        li      t0, 300
        vsetvli t0, t0, e8, m8, tu, mu
        TRAP    vmsbf.m v0, v8, v0.t
        LEGAL   vmsbf.m v1, v8, v0.t
        KEEP    v1
        TRAP    vmsif.m v0, v9, v0.t
        LEGAL   vmsif.m v2, v9, v0.t
        KEEP    v2
        TRAP    vmsof.m v0, v10, v0.t
        LEGAL   vmsof.m v3, v10, v0.t
        KEEP    v3
        vsetvli t0, zero, e16, m1, tu, mu
        TRAP    viota.m v0, v11, v0.t
        LEGAL   viota.m v4, v11, v0.t
        KEEP    v4
        TRAP    vid.v   v0, v0.t
        LEGAL   vid.v   v5, v0.t
        KEEP    v5

        /* ------------------------------------------------------------ extension sources of less than one register */
        vsetvli t0, zero, e32, m1, tu, mu
        TRAP    vsext.vf2 v12, v12
        LEGAL   vsext.vf2 v12, v13
        KEEP    v12
        vsetvli t0, zero, e64, m2, tu, mu
        TRAP    vzext.vf4 v12, v13
        TRAP    vzext.vf4 v12, v12
        LEGAL   vzext.vf4 v12, v14
        KEEP    v12, 2
        vsetvli t0, zero, e64, m4, tu, mu
        TRAP    vsext.vf8 v16, v19, v0.t
        LEGAL   vsext.vf8 v16, v20, v0.t
        KEEP    v16, 4

        /* ------------------------------------------------------------ reductions into v0 under a mask */
        vsetvli t0, zero, e32, m2, tu, mu
        LEGAL   vredsum.vs v0, v8, v16, v0.t
        KEEP    v0
        RANDOM_MASK
        vsetvli t0, zero, e16, m4, tu, mu
        LEGAL   vwredsumu.vs v0, v8, v16, v0.t
        KEEP    v0
        RANDOM_MASK

        KEEP_ALL
        KEEP_CHECK
        mv      ra, s8
        li      a0, 0
        ret

trap_missing:
        NK_FAIL 1
trap_extra:
        NK_FAIL 2

/* ==========================================================================
 * Illegal-instruction handler
 * ========================================================================== */
        .balign 64
trap_entry:
        csrr    t5, mcause
        li      t4, 2
        bne     t5, t4, trap_cause
        csrr    t5, mepc
        lwu     t4, 0(t5)
        csrr    t6, mtval
        bne     t4, t6, trap_value
        sd      t6, 0(s7)
        addi    s7, s7, 8
        addi    s10, s10, 1
        addi    t5, t5, 4
        csrw    mepc, t5
        mret
trap_cause:
        NK_FAIL 3
trap_value:
        NK_FAIL 6

        .data
        .balign 64
trap_log:
        .fill   128, 1, 0xa5

        KEEP_AREA 50 * 64
