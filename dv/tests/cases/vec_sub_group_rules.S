/* ==========================================================================
 * vec_sub_group_rules.S : register group and vstart rules of an illegal instruction
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Each rule of the illegal-instruction table is tried at two or three LMULs,
   once broken (TRAP) and once in the nearest legal form (LEGAL), whose
   result goes to its own slot of the result area. The handler checks that
   mcause is 2 and that mtval holds the instruction word at mepc, logs
   mtval and vstart, and skips the instruction. */

        .macro  TRAP text:vararg
        addi    s9, s9, 1
        \text
        bne     s9, s10, trap_missing
        .endm

        .macro  LEGAL text:vararg
        \text
        bne     s9, s10, trap_extra
        .endm

/* vstart is left as written by a trapping instruction */
        .macro  VSTART_TRAP count, text:vararg
        li      t1, \count
        csrw    vstart, t1
        TRAP    \text
        csrr    t2, vstart
        NK_EXPECT t2, \count, 4
        csrw    vstart, zero
        .endm

        .macro  SCALAR reg
        sd      \reg, 0(s11)
        addi    s11, s11, 64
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
        la      a0, source
        vs8r.v  v24, (a0)
        RANDOM_MASK
        li      s6, 0x6b3c91e7d2a4058f

        /* ------------------------------------------------------------ alignment at EMUL */
        vsetvli t0, zero, e32, m2, tu, mu
        TRAP    vadd.vv v8, v16, v25
        LEGAL   vadd.vv v8, v16, v26
        KEEP    v8, 2
        vsetvli t0, zero, e16, m4, tu, mu
        TRAP    vsub.vx v12, v18, s6
        LEGAL   vsub.vx v12, v16, s6
        KEEP    v12, 4
        li      t0, 200
        vsetvli t0, t0, e8, m8, ta, mu
        TRAP    vand.vi v12, v16, 3
        LEGAL   vand.vi v8, v16, 3
        KEEP    v8, 8

        /* whole-register accesses and moves at their register count */
        TRAP    vmv2r.v v9, v16
        LEGAL   vmv2r.v v10, v16
        KEEP    v10, 2
        TRAP    vl4re32.v v6, (a0)
        LEGAL   vl4re32.v v4, (a0)
        KEEP    v4, 4
        TRAP    vs2r.v  v3, (s11)
        LEGAL   vs2r.v  v2, (s11)
        addi    s11, s11, 128

        /* data group of a load at EMUL 8 (e8, m2, EEW 32) */
        vsetvli t0, zero, e8, m2, tu, mu
        TRAP    vle32.v v4, (a0)
        LEGAL   vle32.v v8, (a0)
        KEEP    v8, 8

        /* index group at its own EMUL: 4 at e8, m1 with EEW 32, 8 at e16, m2 with EEW 64 */
        vsetvli t0, zero, e32, m4, tu, mu
        vid.v   v20
        li      t1, 7
        vmul.vx v20, v20, t1
        vand.vi v20, v20, 15
        vsll.vi v20, v20, 2
        vsetvli t0, zero, e8, m1, tu, mu
        TRAP    vluxei32.v v8, (a0), v18
        LEGAL   vluxei32.v v8, (a0), v20
        KEEP    v8
        vsetvli t0, zero, e64, m8, tu, mu
        vid.v   v16
        li      t1, 11
        vmul.vx v16, v16, t1
        li      t1, 31
        vand.vx v16, v16, t1
        vsll.vi v16, v16, 3
        li      t0, 27
        vsetvli t0, t0, e16, m2, tu, ma
        TRAP    vloxei64.v v8, (a0), v12, v0.t
        LEGAL   vloxei64.v v8, (a0), v16, v0.t
        KEEP    v8, 2
        RANDOM_VREGS
        RANDOM_MASK

        /* ------------------------------------------------------------ SEW 64 or LMUL 8 for widening and narrowing */
        vsetvli t0, zero, e64, m1, tu, mu
        TRAP    vwadd.vv v8, v16, v18
        vsetvli t0, zero, e32, m1, tu, mu
        LEGAL   vwadd.vv v8, v16, v18
        KEEP    v8, 2
        vsetvli t0, zero, e16, m8, tu, mu
        TRAP    vnsrl.wi v8, v16, 3
        vsetvli t0, zero, e16, m4, tu, mu
        LEGAL   vnsrl.wi v8, v16, 3
        KEEP    v8, 4
        vsetvli t0, zero, e8, m8, tu, mu
        TRAP    vwmaccu.vx v16, s6, v8
        vsetvli t0, zero, e8, m4, tu, mu
        LEGAL   vwmaccu.vx v16, s6, v8
        KEEP    v16, 8
        vsetvli t0, zero, e64, m2, tu, mu
        TRAP    vwredsum.vs v1, v8, v2
        vsetvli t0, zero, e32, m2, tu, mu
        LEGAL   vwredsum.vs v1, v8, v2
        KEEP    v1

        /* ------------------------------------------------------------ masked, vd v0 */
        vsetvli t0, zero, e16, m1, tu, mu
        TRAP    vadd.vv v0, v8, v16, v0.t
        LEGAL   vadd.vv v1, v8, v16, v0.t
        KEEP    v1
        li      t0, 45
        vsetvli t0, t0, e16, m2, tu, mu
        TRAP    vle16.v v0, (a0), v0.t
        LEGAL   vle16.v v2, (a0), v0.t
        KEEP    v2, 2
        vsetvli t0, zero, e32, m4, tu, ma
        TRAP    vslidedown.vi v0, v8, 3, v0.t
        LEGAL   vslidedown.vi v4, v8, 3, v0.t
        KEEP    v4, 4
        vsetvli t0, zero, e64, m8, tu, mu
        TRAP    vmul.vx v0, v8, s6, v0.t
        LEGAL   vmul.vx v8, v16, s6, v0.t
        KEEP    v8, 8

        /* ------------------------------------------------------------ vadc, vsbc and vmerge, vd v0 */
        vsetvli t0, zero, e8, m1, tu, mu
        TRAP    vadc.vvm v0, v8, v16, v0
        LEGAL   vadc.vvm v1, v8, v16, v0
        KEEP    v1
        vsetvli t0, zero, e32, m2, tu, mu
        TRAP    vsbc.vxm v0, v8, s6, v0
        LEGAL   vsbc.vxm v2, v8, s6, v0
        KEEP    v2, 2
        li      t0, 21
        vsetvli t0, t0, e64, m4, ta, mu
        TRAP    vmerge.vim v0, v8, 5, v0
        LEGAL   vmerge.vim v4, v8, 5, v0
        KEEP    v4, 4

        /* ------------------------------------------------------------ widening, narrow source in the destination */
        vsetvli t0, zero, e16, m1, tu, mu
        TRAP    vwadd.vv v8, v8, v16
        LEGAL   vwadd.vv v8, v9, v16
        KEEP    v8, 2
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, zero, e16, m2, tu, mu
        TRAP    vwmul.vv v8, v12, v8
        LEGAL   vwmul.vv v8, v12, v10
        KEEP    v8, 4
        vsetvli t0, zero, e8, m4, tu, mu
        TRAP    vwaddu.wv v8, v8, v8
        LEGAL   vwaddu.wv v8, v16, v12
        KEEP    v8, 8
        li      t0, 50
        vsetvli t0, t0, e32, m2, tu, mu
        /* vs2 in the top of vd would read one register at two widths, which
           RVV 1.0 reserves, so the legal form keeps vs2 apart */
        TRAP    vwmacc.vx v16, s6, v16, v0.t
        LEGAL   vwmacc.vx v16, s6, v20, v0.t
        KEEP    v16, 4

        /* ------------------------------------------------------------ narrowing, destination above the lowest source register */
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, zero, e16, m1, tu, mu
        TRAP    vnsrl.wi v9, v8, 3
        LEGAL   vnsrl.wi v8, v8, 3
        KEEP    v8
        li      t1, 2
        csrw    vxrm, t1
        csrw    vxsat, zero
        vsetvli t0, zero, e8, m2, tu, mu
        TRAP    vnclipu.wv v18, v16, v24
        csrr    t2, vxsat
        NK_EXPECT t2, 0, 5
        LEGAL   vnclipu.wv v16, v16, v24
        KEEP    v16, 2
        csrr    t2, vxsat
        SCALAR  t2
        li      t0, 37
        vsetvli t0, t0, e32, m4, tu, ma
        TRAP    vnsra.wx v12, v8, s6, v0.t
        LEGAL   vnsra.wx v8, v8, s6, v0.t
        KEEP    v8, 4

        /* ------------------------------------------------------------ mask results inside a source group */
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, zero, e16, m2, tu, mu
        TRAP    vmseq.vv v9, v8, v16
        LEGAL   vmseq.vv v8, v8, v16
        KEEP    v8
        vsetvli t0, zero, e32, m4, tu, mu
        TRAP    vmsltu.vv v19, v8, v16, v0.t
        LEGAL   vmsltu.vv v16, v8, v16, v0.t
        KEEP    v16
        vsetvli t0, zero, e8, m8, tu, mu
        TRAP    vmadc.vv v13, v16, v8
        LEGAL   vmadc.vv v8, v16, v8
        KEEP    v8
        vsetvli t0, zero, e64, m8, tu, mu
        TRAP    vmsgt.vi v20, v16, 3
        LEGAL   vmsgt.vi v16, v16, 3
        KEEP    v16
        /* any overlap is allowed at LMUL 1 */
        vsetvli t0, zero, e16, m1, tu, mu
        LEGAL   vmsne.vv v12, v12, v12
        KEEP    v12

        /* ------------------------------------------------------------ extensions, source below the top of the destination */
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, zero, e16, m2, tu, mu
        TRAP    vzext.vf2 v8, v8
        LEGAL   vzext.vf2 v8, v9
        KEEP    v8, 2
        vsetvli t0, zero, e32, m4, tu, mu
        TRAP    vsext.vf4 v8, v10, v0.t
        LEGAL   vsext.vf4 v8, v11, v0.t
        KEEP    v8, 4
        li      t0, 53
        vsetvli t0, t0, e64, m8, ta, ma
        TRAP    vzext.vf2 v16, v16
        LEGAL   vzext.vf2 v16, v20
        KEEP    v16, 8
        vsetvli t0, zero, e64, m8, tu, mu
        TRAP    vsext.vf8 v8, v14
        LEGAL   vsext.vf8 v8, v15
        KEEP    v8, 8

        /* ------------------------------------------------------------ viota and the mask scans, vd over vs2 */
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, zero, e8, m4, tu, mu
        TRAP    viota.m v8, v10
        LEGAL   viota.m v8, v12
        KEEP    v8, 4
        vsetvli t0, zero, e32, m2, tu, mu
        TRAP    viota.m v8, v9, v0.t
        LEGAL   viota.m v8, v10, v0.t
        KEEP    v8, 2
        li      t0, 300
        vsetvli t0, t0, e8, m8, tu, mu
        TRAP    vmsbf.m v3, v3
        LEGAL   vmsbf.m v3, v4
        KEEP    v3
        TRAP    vmsif.m v5, v5, v0.t
        LEGAL   vmsif.m v5, v6, v0.t
        KEEP    v5
        TRAP    vmsof.m v6, v6
        LEGAL   vmsof.m v7, v6
        KEEP    v7

        /* ------------------------------------------------------------ slides up, vd over vs2 */
        vsetvli t0, zero, e16, m1, tu, mu
        li      t1, 5
        TRAP    vslideup.vx v8, v8, t1
        LEGAL   vslideup.vx v8, v9, t1
        KEEP    v8
        vsetvli t0, zero, e32, m2, tu, mu
        TRAP    vslide1up.vx v8, v8, s6, v0.t
        LEGAL   vslide1up.vx v8, v10, s6, v0.t
        KEEP    v8, 2
        vsetvli t0, zero, e8, m4, tu, mu
        TRAP    vslideup.vi v8, v8, 2
        LEGAL   vslideup.vi v8, v12, 2
        KEEP    v8, 4
        /* a slide down may overlap */
        LEGAL   vslidedown.vi v16, v16, 2
        KEEP    v16, 4

        /* ------------------------------------------------------------ vstart above zero */
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, zero, e16, m2, tu, mu
        VSTART_TRAP 3, vredmaxu.vs v1, v8, v2
        LEGAL   vredmaxu.vs v1, v8, v2
        KEEP    v1
        vsetvli t0, zero, e8, m4, tu, mu
        VSTART_TRAP 5, vwredsumu.vs v1, v8, v2, v0.t
        LEGAL   vwredsumu.vs v1, v8, v2, v0.t
        KEEP    v1
        vsetvli t0, zero, e32, m8, tu, mu
        VSTART_TRAP 1, vcpop.m t3, v8
        LEGAL   vcpop.m t3, v8
        SCALAR  t3
        VSTART_TRAP 7, vfirst.m t3, v9, v0.t
        LEGAL   vfirst.m t3, v9, v0.t
        SCALAR  t3
        VSTART_TRAP 2, viota.m v16, v9
        LEGAL   viota.m v16, v9
        KEEP    v16, 8
        VSTART_TRAP 4, vmsbf.m v1, v9, v0.t
        LEGAL   vmsbf.m v1, v9, v0.t
        KEEP    v1
        VSTART_TRAP 9, vmsif.m v2, v9
        LEGAL   vmsif.m v2, v9
        KEEP    v2
        VSTART_TRAP 6, vmsof.m v3, v9
        LEGAL   vmsof.m v3, v9
        KEEP    v3
        /* vid.v honours vstart */
        li      t1, 6
        csrw    vstart, t1
        LEGAL   vid.v   v24
        KEEP    v24, 8

        /* every register after the traps */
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
        csrr    t4, vstart
        sd      t4, 8(s7)
        addi    s7, s7, 16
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
source:
        .zero   512
trap_log:
        .fill   1024, 1, 0xa5

        KEEP_AREA 198 * 64
