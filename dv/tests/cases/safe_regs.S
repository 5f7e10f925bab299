/* ==========================================================================
 * safe_regs.S : hart access rules of the safety partition registers
 * ========================================================================== */
#include "nk_test.h"

/* tile 1 moves to partition 1, which becomes the safety partition */
        NK_CONFIG NK_CR_TILE_PART, 0x4
        NK_CONFIG NK_CR_PART_0 + 0x100, 0
        NK_CONFIG NK_CR_PART_0 + 0x104, 0xfffffff
        NK_CONFIG NK_CR_PART_0 + 0x108, 7
        NK_CONFIG 0x1004, 1
        NK_CONFIG 0x0028, 1
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x3

/* Ten refused accesses fill the eight-entry log and drop two. The oldest
   entry is the first refused read of hart 0: kind HART_REG, operation READ,
   node {y 0, x code 1}, partition 0. */
        NK_EXPECT_CFG 0x0040, 0x208
        NK_EXPECT_CFG 0x0044, 0x43
        NK_EXPECT_CFG 0x0048, NK_CTRL_BASE + 0xd000
        NK_EXPECT_CFG 0x004c, 0

#define FLAGS      (NK_SMEM_BASE + 0x300)
#define SAFE_CAUSE 0
#define SAFE_CLEAR 4
#define HIST_RDPTR 8
#define HIST_WRPTR 12
#define GO         0x5afe0001
#define DONE       0x5afe0002

        .text
        .globl  main
main:
        li      s0, FLAGS
        li      s1, NK_CTRL_BASE + 0xd000
        li      t0, 1
        beq     a0, t0, safety_hart

        /* ------------------------------------------------------------ hart 0, outside the safety partition */
        li      t0, GO
1:      ld      t1, 0(s0)
        bne     t1, t0, 1b
        lw      t2, SAFE_CAUSE(s1)
        NK_EXPECT t2, 0, 1
        lw      t2, HIST_RDPTR(s1)
        NK_EXPECT t2, 0, 2
        li      t3, 0x55
        sw      t3, HIST_RDPTR(s1)
        li      t3, 0x1f
        sw      t3, SAFE_CLEAR(s1)
        lw      t2, HIST_WRPTR(s1)
        NK_EXPECT t2, 0, 3
        fence
        /* the external interrupt of the error log reaches safety harts only */
        li      t4, MIP_MEIP
        csrr    t2, mip
        and     t2, t2, t4
        NK_EXPECT t2, 0, 4
        li      t0, GO
        sd      t0, 8(s0)
        li      t0, DONE
2:      ld      t1, 0(s0)
        bne     t1, t0, 2b
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 1, the safety partition */
safety_hart:
        sd      zero, 8(s0)
        lw      t2, SAFE_CAUSE(s1)
        NK_EXPECT t2, 0, 10
        li      t3, 0x2a
        sw      t3, HIST_RDPTR(s1)
        lw      t2, HIST_RDPTR(s1)
        NK_EXPECT t2, 0x2a, 11
        lw      t2, HIST_WRPTR(s1)
        NK_EXPECT t2, 0, 12
        li      t3, 0x1e
        sw      t3, SAFE_CLEAR(s1)
        fence
        lw      t2, SAFE_CAUSE(s1)
        NK_EXPECT t2, 0, 13

        /* hart 0 tries the same registers */
        li      t0, GO
        sd      t0, 0(s0)
3:      ld      t1, 8(s0)
        bne     t1, t0, 3b
        lw      t2, HIST_RDPTR(s1)
        NK_EXPECT t2, 0x2a, 14
        lw      t2, SAFE_CAUSE(s1)
        NK_EXPECT t2, 1, 15

        /* SAFE_CLEAR leaves the level bit ERR alone */
        li      t3, 0x1f
        sw      t3, SAFE_CLEAR(s1)
        fence
        lw      t2, SAFE_CAUSE(s1)
        NK_EXPECT t2, 1, 16

        /* the error log raises this hart's external interrupt */
        li      t4, MIP_MEIP
        li      t5, 1000
4:      csrr    t2, mip
        and     t2, t2, t4
        bnez    t2, 5f
        addi    t5, t5, -1
        bnez    t5, 4b
        NK_FAIL 17

        /* ------------------------------------------------------------ wrong sizes and directions */
5:      li      t3, 0x77
        sd      t3, HIST_RDPTR(s1)
        sw      t3, SAFE_CAUSE(s1)
        sw      t3, HIST_WRPTR(s1)
        lw      t2, SAFE_CLEAR(s1)
        NK_EXPECT t2, 0, 18
        lh      t2, SAFE_CAUSE(s1)
        NK_EXPECT t2, 0, 19
        fence
        lw      t2, HIST_RDPTR(s1)
        NK_EXPECT t2, 0x2a, 20
        lw      t2, HIST_WRPTR(s1)
        NK_EXPECT t2, 0, 21

        li      t0, DONE
        sd      t0, 0(s0)
        li      a0, 0
        ret
