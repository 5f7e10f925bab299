/* ==========================================================================
 * vec_fault_vstart.S : a vector access faults midway and resumes from vstart
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

#define NAPOT_4K(reg, label)  la reg, label; srli reg, reg, 2; ori reg, reg, 0x1ff

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        la      t0, handler
        csrw    mtvec, t0
        li      s4, 0
        li      s6, 0
        li      s5, 0

        /* ------------------------------------------------------------ the guard page is closed to U mode */
        NAPOT_4K(t0, guard)
        csrw    pmpaddr0, t0
        li      t0, -1
        csrw    pmpaddr1, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | PMP_NAPOT
        csrw    pmpcfg0, t0

        /* ------------------------------------------------------------ data before the guard page */
        la      a2, guard - 96
        li      t0, 0x0102030405060708
        li      t2, 12
1:      sd      t0, 0(a2)
        slli    t1, t0, 1
        xor     t0, t0, t1
        addi    a2, a2, 8
        addi    t2, t2, -1
        bnez    t2, 1b

        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user
        csrw    mepc, t0
        mret

user:
        /* unit-stride load of 24 words, the last 12 in the guard page */
        li      t0, 24
        vsetvli s3, t0, e64, m4, tu, mu
        vmv.v.i v8, 0
        la      a2, guard - 96
        vle64.v v8, (a2)
        ecall

        /* strided store running into the guard page */
        li      t0, 16
        vsetvli s3, t0, e32, m1, tu, mu
        vid.v   v12
        la      a2, guard - 40
        li      t1, 8
        vsse32.v v12, (a2), t1
        ecall

        /* ------------------------------------------------------------ back in M mode */
        NK_EXPECT s4, 2, 1
        NK_EXPECT s5, 12 * 64 + 5, 2
        SHOW    v8, 4
        la      a0, guard - 128
        li      a1, 192
        call    show_bytes
        mv      ra, s9
        li      a0, 0
        ret

/* ==========================================================================
 * Handler: on a fault, record vstart, open the guard page and retry
 * ========================================================================== */
        .balign 4
handler:
        csrr    s10, mcause
        csrr    s11, mtval
        li      t6, 8
        beq     s10, t6, user_ecall
        slli    s5, s5, 6
        csrr    t6, vstart
        add     s5, s5, t6
        addi    s4, s4, 1
        li      t6, (PMP_NAPOT | PMP_R | PMP_W) | ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8)
        csrw    pmpcfg0, t6
        mret
user_ecall:
        /* the first ecall closes the guard page again, the second returns to M mode */
        li      t6, PMP_NAPOT | ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8)
        csrw    pmpcfg0, t6
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        addi    s6, s6, 1
        li      t6, 2
        bne     s6, t6, 1f
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
1:      mret

        SHOW_SUPPORT

        .data
        .balign 4096
        .zero   4096
guard:  .zero   4096
