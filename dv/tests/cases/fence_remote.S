/* ==========================================================================
 * fence_remote.S : FENCE after remote stores orders them before a flag
 * ========================================================================== */
#include "nk_test.h"

        NK_CONFIG NK_CR_FETCH_EN, 0x3

#define DATA (NK_SMEM_BASE + 14 * NK_SMEM_TILE_SIZE + 0x1000)
#define FLAG (NK_SMEM_BASE + 3 * NK_SMEM_TILE_SIZE + 0x40)
#define WORDS 64
#define READY 0x600df1a6c0ffee22

        .text
        .globl  main
main:
        li      s0, DATA
        li      s1, FLAG
        bnez    a0, reader

        /* ------------------------------------------------------------ hart 0 writes then raises the flag */
        sd      zero, 8(s1)
        li      t0, 0x3c3c000000000000
        li      t2, WORDS
        mv      t3, s0
1:      sd      t0, 0(t3)
        addi    t0, t0, 1
        addi    t3, t3, 8
        addi    t2, t2, -1
        bnez    t2, 1b
        sb      t0, 3(s0)
        fence
        li      t0, READY
        sd      t0, 0(s1)
2:      ld      t1, 8(s1)
        beqz    t1, 2b
        NK_EXPECT t1, 1, 1
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 1 waits for the flag and checks */
reader:
        li      t0, READY
3:      ld      t1, 0(s1)
        bne     t1, t0, 3b
        li      t0, 0x3c3c000000000000
        li      t2, WORDS
        mv      t3, s0
        lbu     t5, 3(s0)
        li      t6, 0x40
        bne     t5, t6, bad
        sb      zero, 3(s0)
4:      ld      t4, 0(t3)
        bne     t4, t0, bad
        addi    t0, t0, 1
        addi    t3, t3, 8
        addi    t2, t2, -1
        bnez    t2, 4b
        li      t0, 1
        j       5f
bad:    li      t0, 2
5:      fence
        sd      t0, 8(s1)
        li      t0, -1
        sd      t0, 0(s1)
        li      a0, 0
        ret
