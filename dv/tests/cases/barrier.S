/* ==========================================================================
 * barrier.S : four harts meet at a barrier and wake from WFI
 * ========================================================================== */
#include "nk_test.h"

        NK_CONFIG NK_CR_BARRIER_MASK_0, 0xf
        NK_CONFIG NK_CR_FETCH_EN, 0xf

#define COUNTER (NK_SMEM_BASE + 3 * NK_SMEM_TILE_SIZE + 0x80)
#define ARRIVE  (NK_CTRL_BASE + NK_HR_ARRIVE_OFFSET)

        .macro  BARRIER
        fence
        sw      zero, 0(s1)
1:      wfi
        csrr    t0, mip
        and     t0, t0, s2
        beqz    t0, 1b
        csrc    mip, s2
        .endm

        .text
        .globl  main
main:
        mv      s4, a0
        li      s0, COUNTER
        addi    s5, s0, 8
        addi    s6, s0, 16
        li      s1, ARRIVE
        li      s2, MIP_BARRIER
        csrs    mie, s2

        /* ------------------------------------------------------------ hart 0 clears, all meet */
        bnez    s4, 5f
        sd      zero, 0(s0)
        sd      zero, 0(s5)
        sd      zero, 0(s6)
5:      BARRIER

        /* ------------------------------------------------------------ two rounds */
        li      t1, 1
        amoadd.d zero, t1, (s0)
        BARRIER
        ld      t2, 0(s0)
        NK_EXPECT t2, 4, 1
        /* the second round takes the barrier event as a trap */
        la      t0, handler
        csrw    mtvec, t0
        li      s7, 0
        slli    t1, s4, 8
        amoadd.d zero, t1, (s5)
        fence
        sw      zero, 0(s1)
3:      bnez    s7, 4f
        wfi
        csrsi   mstatus, MSTATUS_MIE
        csrci   mstatus, MSTATUS_MIE
        j       3b
4:      NK_EXPECT s7, CAUSE_INTERRUPT | 16, 3
        ld      t2, 8(s0)
        NK_EXPECT t2, 0x600, 2

        /* ------------------------------------------------------------ hart 0 waits for the others */
        li      t1, 1
        amoadd.d zero, t1, (s6)
        bnez    s4, done
2:      ld      t2, 16(s0)
        li      t3, 4
        bne     t2, t3, 2b
done:
        li      a0, 0
        ret

        .balign 4
handler:
        csrr    s7, mcause
        csrc    mip, s2
        mret
