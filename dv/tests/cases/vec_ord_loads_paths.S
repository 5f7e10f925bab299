/* ==========================================================================
 * vec_ord_loads_paths.S : scalar load or atomic, then vector load, racing
 * ========================================================================== */
#include "nk_test.h"

/* Hart 3, in partition 1 without regulation, counts every word of one block
   in tile 0 and one in tile 9 up, with scalar and vector stores in turn.
   Words 0 and 3, which hart 0 reads with LR and an AMO, take scalar stores
   only, because the model does not follow an LR or AMO that reaches its
   bank ahead of another hart's vector store that the model has already
   applied.
   Hart 0, in partition 0, reads a word with a scalar load, LR or AMO and at
   once with a vector load on each path of the vector unit, so the vector
   load must return the same or a later count. Partition 0 gets the buckets
   of vec_ord_war_paths, which a vector store to the same home empties
   before each round, and the wait before the pair runs through 16
   lengths. */
        NK_CONFIG NK_CR_TILE_PART, 0x40
        NK_CONFIG NK_CR_PART_0 + 0x100, 0
        NK_CONFIG NK_CR_PART_0 + 0x104, 0xfffffff
        NK_CONFIG NK_CR_PART_0 + 0x108, 7
        NK_CONFIG NK_CR_PART_0 + 0x84, 0x80000040
        NK_CONFIG NK_CR_PART_0 + 0x88, 2
        NK_CONFIG NK_CR_PART_0 + 0x8c, 0x80000010
        NK_CONFIG NK_CR_PART_0 + 0x90, 1
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x9

#define TILE(t)   (NK_SMEM_BASE + (t) * NK_SMEM_TILE_SIZE)
#define LOCAL     (TILE(0) + 0xe000)
#define REMOTE    (TILE(9) + 0xe000)
#define DRAIN     0x400
#define START     (TILE(3) + 0xe000)
#define DONE      (TILE(3) + 0xe040)
#define FINISHED  (TILE(0) + 0xe400)
#define GO        0x60d
#define ROUNDS    16

/* ==========================================================================
 * Reader, hart 0
 * ========================================================================== */
/* s0 block, s1 drain; t1 takes the older access's count and t2 the vector
   load's */
        .macro  READS code, vtype, older, vector, extract
        li      s4, ROUNDS
71:     vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v8, (s1)
        andi    t3, s4, 15
72:     beqz    t3, 73f
        addi    t3, t3, -1
        j       72b
73:     \vtype
        \older
        \vector
        \extract
        bgeu    t2, t1, 74f
        li      a0, \code
        j       nk_exit
74:     addi    s4, s4, -1
        bnez    s4, 71b
        .endm

        .macro  PATHS code
        addi    a1, s0, 8
        READS   \code + 1, "vsetivli zero, 1, e64, m1, tu, mu", \
                "ld t1, 8(s0)", "vle64.v v1, (a1)", "vmv.x.s t2, v1"
        addi    a1, s0, 13
        READS   \code + 2, "vsetivli zero, 16, e8, m1, tu, mu", \
                "ld t1, 16(s0)", "vle8.v v1, (a1)", \
                "vslidedown.vi v2, v1, 3; vsetivli zero, 1, e64, m1, tu, mu; vmv.x.s t2, v2"
        addi    a1, s0, 24
        li      a2, 16
        READS   \code + 3, "vsetivli zero, 2, e64, m1, tu, mu", \
                "ld t1, 40(s0)", "vlse64.v v1, (a1), a2", \
                "vslidedown.vi v2, v1, 1; vmv.x.s t2, v2"
        READS   \code + 4, "vsetivli zero, 2, e64, m1, tu, mu", \
                "ld t1, 48(s0)", "vluxei64.v v1, (s0), v4", \
                "vslidedown.vi v2, v1, 1; vmv.x.s t2, v2"
        READS   \code + 5, "vsetivli zero, 8, e64, m1, tu, mu", \
                "ld t1, 32(s0)", "vle64.v v1, (s0)", \
                "vslidedown.vi v2, v1, 4; vmv.x.s t2, v2"
        READS   \code + 6, "vsetivli zero, 1, e64, m1, tu, mu", \
                "lr.d t1, (s0)", "vle64.v v1, (s0)", "vmv.x.s t2, v1"
        addi    a1, s0, 24
        READS   \code + 7, "vsetivli zero, 1, e64, m1, tu, mu", \
                "amoor.d t1, zero, (a1)", "vle64.v v1, (a1)", "vmv.x.s t2, v1"
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      t0, 3
        beq     a0, t0, writer
        li      t0, LOCAL
        li      t1, REMOTE
        .irp    offset, 0, 8, 16, 24, 32, 40, 48, 56
        sd      zero, \offset(t0)
        sd      zero, \offset(t1)
        .endr
        li      t0, FINISHED
        sd      zero, 0(t0)
        fence
        li      t0, START
        li      t1, GO
        sd      t1, 0(t0)

        /* indices of words 7 and 6 */
        vsetivli zero, 2, e64, m1, tu, mu
        la      t0, indices
        vle64.v v4, (t0)

        li      s0, LOCAL
        addi    s1, s0, DRAIN
        PATHS   0
        li      s0, REMOTE
        addi    s1, s0, DRAIN
        PATHS   10

        fence
        li      t0, DONE
        li      t1, GO
        sd      t1, 0(t0)
        li      t0, FINISHED
1:      ld      t2, 0(t0)
        bne     t2, t1, 1b
        li      a0, 0
        ret

/* ==========================================================================
 * Writer, hart 3: counts until the reader is done
 * ========================================================================== */
writer:
        li      t0, START
        li      t4, GO
2:      ld      t2, 0(t0)
        bne     t2, t4, 2b
        li      s0, LOCAL
        li      s2, REMOTE
        li      s5, DONE
        li      t1, 0xf6
        vsetivli zero, 1, e8, m1, tu, mu
        vmv.s.x v0, t1
        li      t1, 0
        vsetivli zero, 8, e64, m1, tu, mu
3:      addi    t1, t1, 1
        andi    t3, t1, 1
        bnez    t3, 4f
        vmv.v.x v1, t1
        vse64.v v1, (s0), v0.t
        vse64.v v1, (s2), v0.t
        sd      t1, 0(s0)
        sd      t1, 24(s0)
        sd      t1, 0(s2)
        sd      t1, 24(s2)
        j       5f
4:
        .irp    offset, 0, 8, 16, 24, 32, 40, 48, 56
        sd      t1, \offset(s0)
        sd      t1, \offset(s2)
        .endr
5:      ld      t2, 0(s5)
        bne     t2, t4, 3b
        fence
        li      t0, FINISHED
        sd      t4, 0(t0)
        li      a0, 0
        ret

        .data
        .balign 64
indices:
        .dword  56, 48
