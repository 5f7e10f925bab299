/* ==========================================================================
 * pmp_user.S : PMP checks in U mode, with MPRV and a locked entry
 * ========================================================================== */
#include "nk_test.h"

#define NAPOT_4K(reg, label)  la reg, label; srli reg, reg, 2; ori reg, reg, 0x1ff

        .macro  CHECK cause, tval_reg, code
        NK_EXPECT s10, \cause, \code
        beq     s11, \tval_reg, 1f
        NK_FAIL \code + 100
1:
        .endm

        .text
        .globl  main
main:
        mv      s9, ra
        la      t0, handler
        csrw    mtvec, t0

        /* ------------------------------------------------------------ entries */
        NAPOT_4K(t0, secret)
        csrw    pmpaddr0, t0
        NAPOT_4K(t0, readonly)
        csrw    pmpaddr1, t0
        la      t0, tor_low
        srli    t0, t0, 2
        csrw    pmpaddr2, t0
        la      t0, tor_high
        srli    t0, t0, 2
        csrw    pmpaddr3, t0
        li      t0, -1
        csrw    pmpaddr4, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 32) | ((PMP_TOR | PMP_R | PMP_W) << 24) | ((PMP_NAPOT | PMP_R) << 8) | PMP_NAPOT
        csrw    pmpcfg0, t0

        /* ------------------------------------------------------------ enter U mode */
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user
        csrw    mepc, t0
        mret

user:
        la      s0, readonly
        ld      a0, 0(s0)
        NK_EXPECT a0, 0x5a5a5a5a5a5a5a5a, 1
        li      s10, -1
        sd      a0, 8(s0)
        addi    t1, s0, 8
        CHECK   7, t1, 2

        la      s1, secret
        li      s10, -1
        lw      a1, 16(s1)
        addi    t1, s1, 16
        CHECK   5, t1, 3
        li      s10, -1
        amoswap.w a1, a0, (s1)
        sb      a0, 0(s1)
        CHECK   7, s1, 4

        la      s2, tor_low
        sd      a0, 0(s2)
        ld      a2, 0(s2)
        NK_EXPECT a2, 0x5a5a5a5a5a5a5a5a, 5
        li      s10, -1
        jalr    ra, 0(s2)
        CHECK   1, s2, 6
        ecall

        /* ------------------------------------------------------------ MPRV in M mode */
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        li      t0, MSTATUS_MPRV
        csrs    mstatus, t0
        li      s10, -1
        ld      a3, 0(s1)
        CHECK   5, s1, 7
        li      t0, MSTATUS_MPRV
        csrc    mstatus, t0
        ld      a3, 0(s1)
        NK_EXPECT a3, 0x1111111111111111, 8

        /* ------------------------------------------------------------ a locked entry binds M mode */
        li      t0, PMP_L
        csrs    pmpcfg0, t0
        li      s10, -1
        ld      a3, 0(s1)
        CHECK   5, s1, 9
        NAPOT_4K(t0, readonly)
        csrw    pmpaddr0, t0
        csrr    t1, pmpaddr0
        NAPOT_4K(t2, secret)
        bne     t1, t2, fail_lock

        mv      ra, s9
        li      a0, 0
        ret
fail_lock:
        NK_FAIL 10

/* ==========================================================================
 * Handler: U-mode ecall returns to M mode; faults skip the instruction
 * ========================================================================== */
        .balign 4
handler:
        csrr    s10, mcause
        csrr    s11, mtval
        li      t6, 1
        beq     s10, t6, fetch_fault
        li      t6, 8
        bne     s10, t6, skip
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
skip:
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
fetch_fault:
        csrw    mepc, ra
        mret

        .data
        .balign 4096
secret:
        .rept   512
        .dword  0x1111111111111111
        .endr
        .balign 4096
readonly:
        .rept   512
        .dword  0x5a5a5a5a5a5a5a5a
        .endr
        .balign 64
tor_low:
        .fill   16, 8, 0
tor_high:
        .dword  0
