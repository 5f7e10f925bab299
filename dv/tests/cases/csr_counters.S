/* ==========================================================================
 * csr_counters.S : cycle, instret and mcounteren in M and U mode
 * ========================================================================== */
#include "nk_test.h"

#define CAUSE_ILLEGAL 2
#define NO_TRAP       -1

/* The handler leaves the cause of the last trap in s10 and its mtval in s11. */
        .macro  EXPECT_TRAP label, code
        NK_EXPECT s10, CAUSE_ILLEGAL, \code
        la      t6, \label
        lwu     t6, 0(t6)
        beq     s11, t6, 98767f
        NK_FAIL \code + 50
98767:
        li      s10, NO_TRAP
        .endm

        .macro  EXPECT_NO_TRAP code
        NK_EXPECT s10, NO_TRAP, \code
        .endm

/* Fails unless low <= value <= high and high - low < 64 */
        .macro  BETWEEN low, value, high, code
        bltu    \value, \low, 98768f
        bltu    \high, \value, 98768f
        sub     t6, \high, \low
        li      t5, 64
        bltu    t6, t5, 98769f
98768:  NK_FAIL \code
98769:
        .endm

/* One pass in U mode with the given mcounteren: cycle and instret are read
   between two M-mode reads of mcycle and minstret, then time, then ecall
   returns to M mode at the next instruction. */
        .macro  USER_PASS enable, code
        li      t0, \enable
        csrw    mcounteren, t0
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, 1f
        csrw    mepc, t0
        li      s10, NO_TRAP
        csrr    s1, mcycle
        csrr    s4, minstret
        mret
1:      csrr    a0, cycle
        mv      s6, s10
        mv      s7, s11
        li      s10, NO_TRAP
2:      csrr    a1, instret
        mv      s8, s10
        mv      a5, s11
        li      s10, NO_TRAP
3:      csrr    a2, time
        mv      a3, s10
        mv      a4, s11
        ecall
        csrr    s3, mcycle
        csrr    s5, minstret

        /* time traps whatever mcounteren holds */
        mv      s10, a3
        mv      s11, a4
        EXPECT_TRAP 3b, \code + 1

        /* cycle */
        .if     \enable & 1
        mv      s10, s6
        EXPECT_NO_TRAP \code + 2
        bltu    a0, s1, 98770f
        bltu    s3, a0, 98770f
        j       98771f
98770:  NK_FAIL \code + 3
98771:
        .else
        mv      s10, s6
        mv      s11, s7
        EXPECT_TRAP 1b, \code + 4
        .endif

        /* instret */
        .if     \enable & 4
        mv      s10, s8
        EXPECT_NO_TRAP \code + 5
        bgeu    s4, a1, 98772f
        bgeu    a1, s5, 98772f
        j       98773f
98772:  NK_FAIL \code + 6
98773:
        .else
        mv      s10, s8
        mv      s11, a5
        EXPECT_TRAP 2b, \code + 7
        .endif
        li      s10, NO_TRAP
        .endm

        .text
        .globl  main
main:
        mv      s9, ra
        la      t0, handler
        csrw    mtvec, t0
        li      t0, -1
        csrw    pmpaddr0, t0
        li      t0, PMP_NAPOT | PMP_R | PMP_W | PMP_X
        csrw    pmpcfg0, t0
        li      s10, NO_TRAP

        /* ------------------------------------------------------------ M mode ignores mcounteren */
        csrw    mcounteren, x0
        csrr    s1, mcycle
        csrr    s2, cycle
        csrr    s3, mcycle
        EXPECT_NO_TRAP 1
        BETWEEN s1, s2, s3, 2
        csrr    s4, minstret
        csrr    s5, instret
        EXPECT_NO_TRAP 3
        addi    s4, s4, 1
        bne     s4, s5, fail_instret

        /* ------------------------------------------------------------ read-only and absent counters */
10:     csrw    cycle, s1
        EXPECT_TRAP 10b, 10
11:     csrw    instret, s1
        EXPECT_TRAP 11b, 11
12:     csrr    t0, time
        EXPECT_TRAP 12b, 12

        /* ------------------------------------------------------------ mcounteren holds bits 0 and 2 */
        li      t0, -1
        csrw    mcounteren, t0
        csrr    t1, mcounteren
        NK_EXPECT t1, 5, 20
        li      t0, 2
        csrw    mcounteren, t0
        csrr    t1, mcounteren
        NK_EXPECT t1, 0, 21

        /* ------------------------------------------------------------ U mode under each enable */
        USER_PASS 5, 30
        USER_PASS 1, 40
        USER_PASS 4, 50
        USER_PASS 0, 60
        USER_PASS 7, 70

        mv      ra, s9
        li      a0, 0
        ret
fail_instret:
        NK_FAIL 4

/* ==========================================================================
 * Handler: U-mode ecall returns to M mode; other traps skip the instruction
 * ========================================================================== */
        .balign 4
handler:
        csrr    s10, mcause
        csrr    s11, mtval
        li      t6, 8
        bne     s10, t6, 1f
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
        li      s10, NO_TRAP
1:      csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
