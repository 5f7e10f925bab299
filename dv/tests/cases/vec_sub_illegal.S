/* ==========================================================================
 * vec_sub_illegal.S : vector encodings outside the subset and reserved ones
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Each instruction marked TRAP must raise an illegal-instruction exception
   with mtval holding it. The handler keeps mcause and mtval of every trap in
   the trap log, which the final memory comparison checks, counts the traps
   in s10 and skips the instruction. An instruction that should run is
   followed by a check of its result. */

        .macro  TRAP text:vararg
        addi    s9, s9, 1
        \text
        bne     s9, s10, trap_missing
        .endm

/* vstart stays as written when the instruction traps */
        .macro  VSTART_TRAP text:vararg
        li      t1, 3
        csrw    vstart, t1
        TRAP    \text
        csrr    t2, vstart
        NK_EXPECT t2, 3, 2
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s8, ra
        li      s9, 0
        li      s10, 0
        la      s11, trap_log
        la      t0, trap_entry
        csrw    mtvec, t0
        RANDOM_VREGS

        /* ------------------------------------------------------------ outside the subset */
        vsetvli t0, zero, e16, m2, tu, mu
        TRAP    vrgather.vv v8, v16, v24
        TRAP    vrgather.vx v8, v16, t0
        TRAP    vrgather.vi v8, v16, 3
        TRAP    vrgatherei16.vv v8, v16, v24
        TRAP    vcompress.vm v8, v16, v0
        la      a0, scratch
        TRAP    vlseg2e8.v v8, (a0)
        TRAP    vsseg2e16.v v8, (a0)
        li      a1, 8
        TRAP    vlsseg3e16.v v8, (a0), a1
        TRAP    vluxseg2ei16.v v8, (a0), v16
        TRAP    vsoxseg2ei16.v v8, (a0), v16
        /* vfadd.vv v8, v16, v24; vfmv.v.f v8, f0; vfredusum.vs v8, v16, v24 */
        TRAP    .word 0x030c1457
        TRAP    .word 0x5e005457
        TRAP    .word 0x070c1457

        /* ------------------------------------------------------------ SEW 64 multiplies of the high half */
        vsetvli t0, zero, e64, m1, tu, mu
        TRAP    vmulh.vv v8, v16, v24
        TRAP    vmulhu.vx v8, v16, t0
        TRAP    vmulhsu.vv v8, v16, v24
        TRAP    vsmul.vx v8, v16, t0
        vmul.vv v8, v16, v24
        KEEP    v8

        /* ------------------------------------------------------------ register groups */
        vsetvli t0, zero, e32, m2, tu, mu
        TRAP    vadd.vv v9, v16, v24
        TRAP    vadd.vv v8, v17, v24
        TRAP    vle32.v v3, (a0)
        vsetvli t0, zero, e8, m2, tu, mu
        TRAP    vle64.v v8, (a0)
        vsetvli t0, zero, e16, m8, tu, mu
        TRAP    vwadd.vv v8, v16, v24
        TRAP    vnsrl.wi v8, v16, 1
        vsetvli t0, zero, e8, m1, tu, mu
        TRAP    vzext.vf2 v8, v16
        TRAP    vsext.vf4 v8, v16

        /* ------------------------------------------------------------ overlaps that RVV 1.0 reserves */
        vsetvli t0, zero, e16, m1, tu, mu
        TRAP    vwadd.vv v8, v8, v16
        TRAP    vslideup.vi v8, v8, 1
        TRAP    vslide1up.vx v8, v8, t0
        TRAP    viota.m v0, v0
        TRAP    vmsbf.m v0, v0
        vsetvli t0, zero, e16, m2, tu, mu
        TRAP    vmseq.vv v17, v16, v24
        TRAP    vnsrl.wi v17, v16, 2

        /* ------------------------------------------------------------ a non-zero vstart where RVV 1.0 asks for zero */
        vsetvli t0, zero, e32, m1, tu, mu
        VSTART_TRAP vredsum.vs v8, v16, v24
        VSTART_TRAP vwredsum.vs v8, v16, v24
        VSTART_TRAP vcpop.m t1, v16
        VSTART_TRAP vfirst.m t1, v16
        VSTART_TRAP vmsbf.m v8, v16
        VSTART_TRAP viota.m v8, v16
        csrw    vstart, zero

        /* ------------------------------------------------------------ reserved vtype values set vill */
        .irp    value, 0x20, 0x28, 0x04, 0x05, 0x100, 0x8000000000000000
        li      t1, \value
        li      t2, 17
        vsetvl  t3, t2, t1
        NK_EXPECT t3, 0, 3
        csrr    t4, vtype
        NK_EXPECT t4, 0x8000000000000000, 4
        TRAP    vadd.vv v8, v16, v24
        TRAP    vle8.v v8, (a0)
        TRAP    vmv.x.s t5, v16
        .endr
        /* fractional LMUL sets vill, as the specification chooses */
        vsetvli t3, zero, e8, mf2, ta, ma
        NK_EXPECT t3, 0, 5
        TRAP    vadd.vi v8, v16, 1

        /* whole-register moves, loads and stores run while vill is set */
        vmv2r.v v8, v16
        vs2r.v  v8, (s11)
        addi    s11, s11, 128
        vl1re32.v v10, (a0)
        vs1r.v  v10, (s11)
        addi    s11, s11, 64

        /* ------------------------------------------------------------ CSR rules */
        vsetvli t0, zero, e8, m1, tu, mu
        TRAP    csrw vl, t0
        TRAP    csrw vtype, t0
        TRAP    csrw vlenb, t0
        csrr    t1, vlenb
        NK_EXPECT t1, 64, 6
        li      t1, MSTATUS_VS
        csrc    mstatus, t1
        TRAP    vadd.vv v8, v16, v24
        TRAP    vsetvli t0, zero, e8, m1, tu, mu
        TRAP    csrr t2, vl
        TRAP    vle8.v v8, (a0)
        li      t1, MSTATUS_VS_INITIAL
        csrs    mstatus, t1
        vadd.vv v8, v16, v24
        csrr    t1, mstatus
        srli    t1, t1, 9
        andi    t1, t1, 3
        NK_EXPECT t1, 3, 7

        /* ------------------------------------------------------------ reserved memory encodings */
        /* vl3re8.v v8, (a0): whole-register load with nf 3 */
        TRAP    .word 0x42850407
        /* unit-stride load with lumop 0b00011 */
        TRAP    .word 0x02350407

        csrr    t0, mtvec
        mv      ra, s8
        mv      a0, zero
        ret

trap_missing:
        NK_FAIL 1

/* ==========================================================================
 * Illegal-instruction handler: log mcause and mtval, skip the instruction
 * ========================================================================== */
        .balign 64
trap_entry:
        csrr    t5, mcause
        csrr    t6, mtval
        sd      t5, 0(s11)
        sd      t6, 8(s11)
        addi    s11, s11, 16
        addi    s10, s10, 1
        li      t4, 2
        bne     t5, t4, trap_other
        csrr    t5, mepc
        addi    t5, t5, 4
        csrw    mepc, t5
        mret
trap_other:
        NK_FAIL 8

        .data
        .balign 64
scratch:
        .zero   512
trap_log:
        .fill   2048, 1, 0xa5
