/* ==========================================================================
 * ipi_partition.S : a software interrupt to another partition is dropped
 * ========================================================================== */
#include "nk_test.h"

/* tile 2 moves to partition 1, which gets an open window of its own */
        NK_CONFIG NK_CR_TILE_PART, 0x10
        NK_CONFIG NK_CR_PART_0 + 0x100, 0
        NK_CONFIG NK_CR_PART_0 + 0x104, 0xfffffff
        NK_CONFIG NK_CR_PART_0 + 0x108, 7
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x7

#define FLAGS (NK_SMEM_BASE + 0x200)
#define READY 0x600df1a6c0ffee11

        .text
        .globl  main
main:
        li      s0, FLAGS
        li      s1, NK_CTRL_BASE + NK_HR_MSIP_OFFSET
        li      t0, 1
        beq     a0, t0, same_partition
        li      t0, 2
        beq     a0, t0, other_partition

        /* ------------------------------------------------------------ hart 0 */
        sd      zero, 0(s0)
        sd      zero, 16(s0)
        fence
        li      t0, 1
        sw      t0, 8(s1)
        lw      t1, 8(s1)
        NK_EXPECT t1, 0, 1
        sw      t0, 4(s1)
1:      ld      t1, 0(s0)
        beqz    t1, 1b
        fence
        li      t0, READY
        sd      t0, 8(s0)
2:      ld      t1, 16(s0)
        beqz    t1, 2b
        NK_EXPECT t1, 1, 2
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 1, same partition */
same_partition:
        la      t0, handler
        csrw    mtvec, t0
        li      s2, 0
        li      t0, MIP_MSIP
        csrs    mie, t0
3:      bnez    s2, 6f
        wfi
        csrsi   mstatus, MSTATUS_MIE
        csrci   mstatus, MSTATUS_MIE
        j       3b
6:      fence
        li      t0, 1
        sd      t0, 0(s0)
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 2, other partition */
other_partition:
        li      t0, READY
4:      ld      t1, 8(s0)
        bne     t1, t0, 4b
        lw      t2, 8(s1)
        lw      t3, 4(s1)
        add     t2, t2, t3
        seqz    t2, t2
        fence
        sd      t2, 16(s0)
        li      a0, 0
        ret

        .balign 4
handler:
        csrr    s3, mcause
        sw      zero, 4(s1)
        fence
        li      s2, 1
        mret
