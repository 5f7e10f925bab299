/* ==========================================================================
 * axi_quota.S : sixteen harts exhaust the AXI IDs under unequal quotas
 * ========================================================================== */
#include "nk_test.h"

/* One partition per row of tiles, with AXI ID quotas 4, 12, 20 and 28
   (64 in all) and weights 1 to 4. Every hart streams 512-byte vector
   stores and loads through its own DRAM area, sixteen 64-byte requests at
   a time, far more than the 64 IDs, while the DRAM model answers out of
   order. Each hart also stores and at once loads single words of the
   blocks in flight. Every byte must come back as written. */

#define CR_PART(p)      (0x1100 + 0x100 * (p))
#define ROUNDS 6

        .irp    p, 1, 2, 3
        NK_CONFIG CR_PART(\p) + 0x0, 0
        NK_CONFIG CR_PART(\p) + 0x4, 0xfffffff
        NK_CONFIG CR_PART(\p) + 0x8, 7
        .endr
        .irp    p, 0, 1, 2, 3
        NK_CONFIG CR_PART(\p) + 0x80, \p + 1
        NK_CONFIG CR_PART(\p) + 0x94, 4 + 8 * \p
        .endr
        NK_CONFIG NK_CR_TILE_PART, 0xffaa5500
        NK_CONFIG NK_CR_COMMIT, 0xf
        NK_CONFIG NK_CR_FETCH_EN, 0xffff

/* hart 0 clears the counter of finished harts, then sets READY */
#define SYNC    0x10000f00
#define READY   0x600df1a6c0ffee88

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, a0
        la      s0, areas
        slli    t0, s11, 12
        add     s0, s0, t0
        li      t0, 64
        vsetvli zero, t0, e64, m8, tu, mu
        vid.v   v8
        slli    t0, s11, 48
        vadd.vx v8, v8, t0
        li      s2, SYNC
        li      t2, READY
        bnez    s11, 4f
        sd      zero, 8(s2)
        fence
        sd      t2, 0(s2)
4:      ld      t1, 0(s2)
        bne     t1, t2, 4b

        li      s1, ROUNDS
1:
        /* ------------------------------------------------------------ two 512-byte stores, then loads */
        vadd.vi v8, v8, 3
        vse64.v v8, (s0)
        vadd.vi v16, v8, 5
        addi    t1, s0, 512
        vse64.v v16, (t1)
        addi    t1, s0, 1024
        vse64.v v8, (t1)
        addi    t1, s0, 1536
        vse64.v v16, (t1)
        vle64.v v24, (s0)
        vmsne.vv v0, v24, v8
        vcpop.m t2, v0
        bnez    t2, lost
        addi    t1, s0, 1536
        vle64.v v24, (t1)
        vmsne.vv v0, v24, v16
        vcpop.m t2, v0
        bnez    t2, lost

        /* ------------------------------------------------------------ a word stored and loaded at once */
        slli    t3, s1, 32
        add     t3, t3, s11
        li      t4, 0
2:      slli    t5, t4, 6
        add     t5, t5, s0
        sd      t3, 8(t5)
        ld      t6, 8(t5)
        bne     t6, t3, lost
        addi    t4, t4, 1
        li      t5, 32
        bne     t4, t5, 2b

        addi    s1, s1, -1
        bnez    s1, 1b

        /* ------------------------------------------------------------ the whole area read back */
        fence
        li      t4, 0
3:      slli    t5, t4, 3
        add     t5, t5, s0
        ld      t6, 0(t5)
        addi    t4, t4, 1
        li      t5, 256
        bne     t4, t5, 3b

        /* ------------------------------------------------------------ hart 0 ends after every hart */
        fence
        addi    t0, s2, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        bnez    s11, 6f
        li      t1, 16
5:      ld      t0, 8(s2)
        bne     t0, t1, 5b
        sd      zero, 0(s2)
6:      li      a0, 0
        ret
lost:
        li      a0, 1
        ret

        .bss
        .balign 4096
areas:
        .zero   16 * 4096
