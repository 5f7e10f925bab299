/* ==========================================================================
 * vec_sub_mask_vs1.S : mask results that overlap their vs1 group
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* A mask result may overlap a source group only in its lowest register.
   RVV 1.0 reserves the other overlaps, and each instruction marked TRAP
   must raise an illegal-instruction exception with mtval holding it. The
   handler logs mcause and mtval and skips the instruction. */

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

        /* ------------------------------------------------------------ lowest register of vs1 */
        vsetvli t0, zero, e16, m2, tu, mu
        vmseq.vv v24, v16, v24
        vsetvli t0, zero, e32, m4, tu, mu
        vmsltu.vv v12, v16, v12
        vsetvli t0, zero, e8, m8, tu, mu
        KEEP_MASK v24
        KEEP_MASK v12

        /* ------------------------------------------------------------ other registers of vs1 */
        vsetvli t0, zero, e16, m2, tu, mu
        TRAP    vmseq.vv v27, v16, v26
        vsetvli t0, zero, e16, m4, tu, mu
        TRAP    vmsne.vv v23, v8, v20
        vsetvli t0, zero, e32, m2, tu, mu
        TRAP    vmadc.vvm v13, v16, v12, v0

        vsetvli t0, zero, e8, m8, tu, mu
        KEEP_ALL
        KEEP_CHECK
        mv      ra, s8
        li      a0, 0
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
        NK_FAIL 2

        .data
        .balign 64
trap_log:
        .fill   64, 1, 0xa5

        KEEP_AREA 34 * 64
