/* ==========================================================================
 * vec_sub_corners.S : vector forms, overlaps and reserved encodings at the edges
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Each instruction marked TRAP must raise an illegal-instruction exception
   with mtval holding it. The handler logs mcause and mtval, which the final
   memory comparison checks, counts the traps in s10 and skips the
   instruction. */

        .macro  TRAP text:vararg
        addi    s9, s9, 1
        \text
        bne     s9, s10, trap_missing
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

        /* ------------------------------------------------------------ extensions */
        vsetvli t0, zero, e64, m8, tu, mu
        vsext.vf8 v8, v16
        KEEP    v8, 8
        vsetvli t0, zero, e32, m4, tu, mu
        vzext.vf4 v8, v20
        KEEP    v8, 4
        li      t0, 11
        vsetvli t0, t0, e64, m2, tu, mu
        vzext.vf4 v8, v27, v0.t
        KEEP    v8, 2
        vsetvli t0, zero, e16, m1, tu, mu
        vsext.vf2 v8, v17
        KEEP    v8
        li      t0, 29
        vsetvli t0, t0, e32, m4, tu, mu
        vsext.vf2 v12, v22, v0.t
        KEEP    v12, 4
        vsetvli t0, zero, e64, m2, tu, mu
        vsext.vf2 v10, v11
        KEEP    v10, 2

        /* ------------------------------------------------------------ widening unsigned multiply */
        vsetvli t0, zero, e8, m1, tu, mu
        vwmulu.vv v8, v16, v24
        KEEP    v8, 2
        li      t1, 0xc3
        vsetvli t0, zero, e16, m2, tu, mu
        vwmulu.vx v8, v16, t1
        KEEP    v8, 4
        li      t0, 37
        vsetvli t0, t0, e32, m4, tu, mu
        vwmulu.vv v8, v16, v24, v0.t
        KEEP    v8, 8

        /* ------------------------------------------------------------ mask logical */
        vsetvli t0, zero, e8, m8, tu, mu
        vmorn.mm v8, v16, v24
        KEEP_MASK v8
        li      t0, 100
        vsetvli t0, t0, e16, m2, tu, mu
        vmorn.mm v9, v17, v25
        vsetvli t0, zero, e8, m8, tu, mu
        KEEP_MASK v9

        /* ------------------------------------------------------------ scalar moves */
        li      t2, 0x5aa5c33c0ff0f00f
        li      t0, 4
        vsetvli t0, t0, e32, m1, tu, mu
        vmv.s.x v8, t2
        KEEP    v8
        vsetvli t0, zero, e64, m4, tu, mu
        vmv.s.x v12, t2
        KEEP    v12, 4
        vsetvli t0, zero, e8, m1, tu, mu
        vmv.s.x v13, t2
        KEEP    v13

        /* vmv.s.x writes nothing at vl 0, and vmv.x.s still reads element 0 */
        vsetvli t0, zero, e16, m1, tu, mu
        vmv.v.i v9, 7
        vsetivli t0, 0, e16, m1, tu, mu
        vmv.s.x v9, t2
        vmv.x.s a4, v9
        NK_EXPECT a4, 7, 1
        vsetvli t0, zero, e16, m1, tu, mu
        KEEP    v9

        /* ------------------------------------------------------------ vfirst.m without a set bit */
        vsetvli t0, zero, e8, m1, tu, mu
        vmxor.mm v9, v9, v9
        vfirst.m a5, v9
        NK_EXPECT a5, -1, 2
        vsetivli t0, 0, e8, m1, tu, mu
        vfirst.m a5, v16
        NK_EXPECT a5, -1, 3
        vcpop.m a6, v16
        NK_EXPECT a6, 0, 4

        /* ------------------------------------------------------------ v0 read as vs1 data */
        vsetvli t0, zero, e8, m1, tu, mu
        vadd.vi v0, v16, 3
        vsetvli t0, zero, e32, m1, tu, mu
        vadd.vv v8, v17, v0
        KEEP    v8
        vsetvli t0, zero, e16, m1, tu, mu
        vxor.vv v9, v18, v0
        KEEP    v9
        RANDOM_MASK

        /* ------------------------------------------------------------ permitted source overlaps */
        /* vs1 in the top of the widening destination */
        vsetvli t0, zero, e16, m1, tu, mu
        vmv1r.v v9, v20
        vwadd.vv v8, v16, v9
        KEEP    v8, 2
        li      t0, 13
        vsetvli t0, t0, e8, m2, tu, mu
        vmv2r.v v10, v22
        vwsubu.vv v8, v18, v10
        vsetvli t0, zero, e8, m4, tu, mu
        KEEP    v8, 4

        /* mask result onto the low register of vs1 */
        vsetvli t0, zero, e16, m2, tu, mu
        vmv2r.v v12, v26
        vmseq.vv v12, v16, v12
        vmv2r.v v14, v28
        vmsltu.vv v14, v18, v14
        vsetvli t0, zero, e8, m8, tu, mu
        KEEP_MASK v12
        KEEP_MASK v14

        /* ------------------------------------------------------------ reserved overlaps */
        vsetvli t0, zero, e16, m2, tu, mu
        TRAP    vzext.vf2 v8, v8
        vsetvli t0, zero, e16, m1, tu, mu
        TRAP    vsext.vf2 v8, v8
        TRAP    vwadd.vv v8, v16, v8
        vsetvli t0, zero, e16, m2, tu, mu
        TRAP    vadc.vvm v0, v8, v16, v0
        TRAP    vsbc.vxm v0, v8, t0, v0
        TRAP    vmerge.vvm v0, v8, v16, v0

        /* ------------------------------------------------------------ reserved unary codes */
        /* VXUNARY0 with vs1 1 and VMUNARY0 with vs1 4: vd v8, vs2 v16, unmasked */
        TRAP    .word 0x4b00a457
        TRAP    .word 0x53022457

        /* every result register after the traps */
        KEEP_ALL
        KEEP_CHECK
        mv      ra, s8
        li      a0, 0
        ret

trap_missing:
        NK_FAIL 5

/* ==========================================================================
 * Illegal-instruction handler: log mcause and mtval, skip the instruction
 * ========================================================================== */
        .balign 64
trap_entry:
        csrr    t5, mcause
        csrr    t6, mtval
        sd      t5, 0(s7)
        sd      t6, 8(s7)
        addi    s7, s7, 16
        addi    s10, s10, 1
        li      t4, 2
        bne     t5, t4, trap_other
        csrr    t5, mepc
        addi    t5, t5, 4
        csrw    mepc, t5
        mret
trap_other:
        NK_FAIL 6

        .data
        .balign 64
trap_log:
        .fill   256, 1, 0xa5

        KEEP_AREA 86 * 64
