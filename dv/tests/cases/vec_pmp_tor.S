/* ==========================================================================
 * vec_pmp_tor.S : vector accesses against TOR regions of PMP in U mode
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* The area is three pages. In the first pass entry 1 is a TOR region over
   the middle page with R and W, and its lower bound is pmpaddr0 of an OFF
   entry. In the second pass entry 0 is a TOR region from address 0 to the
   middle page with R and X, which also covers the code. Entry 2 lets U mode
   fetch the user page in both passes. The handler records each fault and
   skips the instruction, so the elements before the faulting one stay
   complete and the rest undisturbed. */

#define LO              4096
#define HI              8192
#define NAPOT_4K(reg, label)  la reg, label; srli reg, reg, 2; ori reg, reg, 0x1ff
#define TOP(reg, offset)      la reg, area + (offset); srli reg, reg, 2

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        la      t0, handler
        csrw    mtvec, t0
        li      s4, 0
        li      s5, 0

        /* ------------------------------------------------------------ registers that faults leave alone */
        vsetivli zero, 16, e64, m2, tu, mu
        PATTERN v10, 3, 0x1000
        PATTERN v12, 5, 0x2000
        PATTERN v14, 7, 0x3000
        PATTERN v16, 9, 0x4000
        PATTERN v20, 11, 0x5000
        PATTERN v26, 13, 0x6000
        vsetivli zero, 4, e64, m1, tu, mu
        la      a2, indices
        vle64.v v4, (a2)

        /* ------------------------------------------------------------ pass 1: entry 1 TOR over the middle page */
        TOP(t0, LO)
        csrw    pmpaddr0, t0
        TOP(t0, HI)
        csrw    pmpaddr1, t0
        NAPOT_4K(t0, user_page)
        csrw    pmpaddr2, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_X) << 16) | ((PMP_TOR | PMP_R | PMP_W) << 8)
        csrw    pmpcfg0, t0
        la      s8, after_first
        la      t0, user_first
        j       enter_user
after_first:

        /* ------------------------------------------------------------ pass 2: entry 0 TOR from address 0 */
        TOP(t0, LO)
        csrw    pmpaddr0, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_X) << 16) | (PMP_TOR | PMP_R | PMP_X)
        csrw    pmpcfg0, t0
        la      s8, after_second
        la      t0, user_second
        j       enter_user
after_second:
        csrw    pmpcfg0, zero

        /* ------------------------------------------------------------ faults and results */
        NK_EXPECT s4, 6, 1
        NK_EXPECT s5, (((4 * 64 + 3) * 64 + 8) * 64 + 8) * 64, 2
        SHOW    v8, 2
        SHOW    v10, 2
        SHOW    v12, 1
        SHOW    v14, 1
        SHOW    v16, 2
        SHOW    v24, 2
        SHOW    v26, 2
        la      a0, area + HI - 64
        li      a1, 128
        call    show_bytes
        la      a0, area + LO - 64
        li      a1, 128
        call    show_bytes
        mv      ra, s9
        li      a0, 0
        ret

enter_user:
        csrw    mepc, t0
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        mret

/* ==========================================================================
 * Handler: record a fault and skip the access, or leave U mode on ecall
 * ========================================================================== */
        .balign 4
handler:
        csrr    s10, mcause
        li      t6, 8
        beq     s10, t6, leave_user
        csrr    s11, mtval
        csrr    t6, vstart
        slli    s5, s5, 6
        add     s5, s5, t6
        addi    s4, s4, 1
        csrw    vstart, zero
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
leave_user:
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
        csrw    mepc, s8
        mret

        SHOW_SUPPORT

/* ==========================================================================
 * User page
 * ========================================================================== */
        .text
        .balign 4096
user_page:
user_first:
        /* inside the region: no fault */
        vsetivli zero, 16, e64, m2, tu, mu
        la      a2, area + LO
        vle64.v v8, (a2)

        /* starts below it: faults at element 0 */
        la      a2, area + LO - 64
        vle64.v v10, (a2)

        /* the same with elements 0 to 7 masked off: no fault */
        vsetivli zero, 1, e16, m1, tu, mu
        li      t0, 0xff00
        vmv.s.x v0, t0
        vsetivli zero, 16, e64, m2, tu, mu
        vle64.v v16, (a2), v0.t

        /* strided down across the lower bound: faults at element 4 */
        vsetivli zero, 8, e64, m1, tu, mu
        la      a2, area + LO + 24
        li      t1, -8
        vlse64.v v12, (a2), t1

        /* indexed, the fourth index below the region: faults at element 3 */
        vsetivli zero, 4, e64, m1, tu, mu
        la      a2, area
        vluxei64.v v14, (a2), v4

        /* store across the upper bound: faults at element 8 */
        vsetivli zero, 16, e32, m1, tu, mu
        la      a2, area + HI - 32
        vse32.v v20, (a2)
        ecall

user_second:
        /* below the bound: no fault */
        vsetivli zero, 16, e64, m2, tu, mu
        la      a2, area + LO - 128
        vle64.v v24, (a2)

        /* across it: faults at element 8 */
        la      a2, area + LO - 64
        vle64.v v26, (a2)

        /* no write permission: faults at element 0 */
        vsetivli zero, 1, e64, m1, tu, mu
        vse64.v v20, (a2)
        ecall
        .balign 4096

        .data
        .balign 64
indices:
        .dword  LO, LO + 8, HI - 8, LO - 8

        .balign 4096
area:
        .set    word, 0
        .rept   1536
        .dword  0x0123456789abcdef ^ (word * 0x9e3779b97f4a7c15)
        .set    word, word + 1
        .endr
