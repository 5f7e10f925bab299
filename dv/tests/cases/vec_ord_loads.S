/* ==========================================================================
 * vec_ord_loads.S : a vector load never sees older data than a scalar load
 * ========================================================================== */
#include "nk_test.h"

/* Hart 1 counts a word up with scalar stores. Hart 0 reads it with a scalar
   load and then a vector load, so the vector load must return the same or
   a later count. Partition 0 gets a one-word tile-port bucket refilled at
   1/16 word a cycle, so that the scalar load of the local word still waits
   for its token when the vector load reaches the tile port. */
        NK_CONFIG NK_CR_PART_0 + 0x8c, 0x80000010
        NK_CONFIG NK_CR_PART_0 + 0x90, 1
        NK_CONFIG NK_CR_COMMIT, 1
        NK_CONFIG NK_CR_FETCH_EN, 0x3

#define LOCAL     (NK_SMEM_BASE + 0xd000)
#define REMOTE    (NK_SMEM_BASE + 2 * NK_SMEM_TILE_SIZE + 0xd000)
#define DRAIN     (NK_SMEM_BASE + 0xd040)
#define DONE      (NK_SMEM_BASE + NK_SMEM_TILE_SIZE + 0xd000)
#define START     (NK_SMEM_BASE + NK_SMEM_TILE_SIZE + 0xd040)
#define GO        0x10ad
#define ROUNDS    40

        .macro  READS word
        li      s0, \word
        li      s4, ROUNDS
1:      vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v8, (s1)
        vsetivli zero, 1, e64, m1, tu, mu
        ld      t1, 0(s0)
        vle64.v v1, (s0)
        vmv.x.s t2, v1
        bltu    t2, t1, older
        addi    s4, s4, -1
        bnez    s4, 1b
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        bnez    a0, writer

        /* ------------------------------------------------------------ hart 0 */
        li      t0, LOCAL
        sd      zero, 0(t0)
        li      t0, REMOTE
        sd      zero, 0(t0)
        fence
        li      t0, START
        li      t1, GO
        sd      t1, 0(t0)
        li      s1, DRAIN
        READS   LOCAL
        READS   REMOTE
        li      t0, DONE
        li      t1, GO
2:      ld      t2, 0(t0)
        bne     t2, t1, 2b
        li      a0, 0
        ret
older:
        NK_FAIL 1

/* ==========================================================================
 * Hart 1: counts both words up until hart 0 has read them
 * ========================================================================== */
writer:
        li      t0, START
        li      t1, GO
3:      ld      t2, 0(t0)
        bne     t2, t1, 3b
        li      s0, LOCAL
        li      s2, REMOTE
        li      t1, 0
        li      s3, 40 * ROUNDS
4:      addi    t1, t1, 1
        sd      t1, 0(s0)
        sd      t1, 0(s2)
        addi    s3, s3, -1
        bnez    s3, 4b
        fence
        li      t0, DONE
        li      t1, GO
        sd      t1, 0(t0)
        li      a0, 0
        ret
