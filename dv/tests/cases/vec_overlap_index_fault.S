/* ==========================================================================
 * vec_overlap_index_fault.S : overlapped indexed loads fault and restart
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

#define NAPOT_4K(reg, label)  la reg, label; srli reg, reg, 2; ori reg, reg, 0x1ff

/* Each load shares a register between its destination and index groups,
   and its first faulting element lies in that register. The guard page is
   closed to U mode, so the load traps there, the handler opens the page,
   and the load restarts from vstart with its prestart elements and its
   remaining indices both in the shared register. */

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        KEEP_INIT
        la      t0, handler
        csrw    mtvec, t0
        li      s4, 0
        li      s5, 0
        li      s6, 0
        la      s2, guard - 128

        /* ------------------------------------------------------------ the guard page is closed to U mode */
        NAPOT_4K(t0, guard)
        csrw    pmpaddr0, t0
        li      t0, -1
        csrw    pmpaddr1, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | PMP_NAPOT
        csrw    pmpcfg0, t0

        /* ------------------------------------------------------------ data either side of the guard boundary */
        la      a2, guard - 128
        li      t0, 0x2545f4914f6cdd1d
        li      t1, 0x5851f42d4c957f2d
        li      t2, 0x14057b7ef767814f
        li      t3, 48
1:      mul     t0, t0, t1
        add     t0, t0, t2
        sd      t0, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 1b

        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user
        csrw    mepc, t0
        mret

user:
        /* index EEW 8 in v15 under EEW 64 data; elements 60 to 63 in the guard page */
        RANDOM_VREGS
        vsetvli t0, x0, e8, m1, tu, mu
        vid.v   v15
        li      t1, 59
        vmsgtu.vx v0, v15, t1
        li      t1, 37
        vmul.vx v15, v15, t1
        vand.vi v15, v15, 15
        vsll.vi v15, v15, 3
        li      t1, 128
        vor.vx  v15, v15, t1, v0.t
        vsetvli t0, x0, e64, m8, tu, mu
        vluxei8.v v8, (s2), v15
        KEEP_ALL
        vadd.vi v16, v8, 1
        KEEP    v16, 8
        ecall

        /* index EEW 64 from v8 under EEW 8 data; elements 5 and 40 in the guard page */
        RANDOM_VREGS
        vsetvli t0, x0, e64, m8, tu, mu
        vid.v   v16
        li      t1, 37
        vmul.vx v8, v16, t1
        li      t1, 127
        vand.vx v8, v8, t1
        vmseq.vi v0, v16, 5
        li      t1, 40
        vmseq.vx v1, v16, t1
        vmor.mm v0, v0, v1
        li      t1, 128
        vor.vx  v8, v8, t1, v0.t
        vsetvli t0, x0, e8, m1, tu, mu
        vluxei64.v v8, (s2), v8
        KEEP_ALL
        vadd.vi v16, v8, 1
        KEEP    v16
        ecall

        /* index EEW 64 from v8 under EEW 16 data, LMUL 2; element 20 in the guard page */
        RANDOM_VREGS
        vsetvli t0, x0, e64, m8, tu, mu
        vid.v   v16
        li      t1, 37
        vmul.vx v8, v16, t1
        vand.vi v8, v8, 15
        vsll.vi v8, v8, 3
        li      t1, 20
        vmseq.vx v0, v16, t1
        li      t1, 128
        vor.vx  v8, v8, t1, v0.t
        li      t0, 50
        vsetvli zero, t0, e16, m2, tu, mu
        vluxei64.v v8, (s2), v8
        KEEP_ALL
        vsetvli t0, x0, e16, m2, tu, mu
        vadd.vi v16, v8, 1
        KEEP    v16, 2
        ecall

        /* ------------------------------------------------------------ back in M mode */
        NK_EXPECT s4, 3, 1
        NK_EXPECT s5, (60 << 12) | (5 << 6) | 20, 2
        KEEP_CHECK
        mv      ra, s9
        li      a0, 0
        ret

/* ==========================================================================
 * Handler: on a fault, record vstart, open the guard page and retry
 * ========================================================================== */
        .balign 4
handler:
        csrr    s8, mcause
        li      t6, 8
        beq     s8, t6, user_ecall
        slli    s5, s5, 6
        csrr    t6, vstart
        add     s5, s5, t6
        addi    s4, s4, 1
        li      t6, (PMP_NAPOT | PMP_R | PMP_W) | ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8)
        csrw    pmpcfg0, t6
        mret
user_ecall:
        /* the first two ecalls close the guard page again, the third returns to M mode */
        li      t6, PMP_NAPOT | ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8)
        csrw    pmpcfg0, t6
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        addi    s6, s6, 1
        li      t6, 3
        bne     s6, t6, 1f
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
1:      mret

        KEEP_AREA 3 * 2048 + 512 + 64 + 128

        .data
        .balign 4096
        .zero   4096
guard:  .zero   4096
