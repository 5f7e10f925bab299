/* ==========================================================================
 * vec_ord_atomic_paths.S : LR, SC or AMO, then vector access of its word
 * ========================================================================== */
#include "nk_test.h"

/* The buckets of vec_ord_war_paths slow the port that each pair meets,
   and the wait before the pair runs through 16 lengths. Every case keeps
   the word it owns in s2 from its own arithmetic. */
        NK_CONFIG NK_CR_PART_0 + 0x84, 0x80000040
        NK_CONFIG NK_CR_PART_0 + 0x88, 2
        NK_CONFIG NK_CR_PART_0 + 0x8c, 0x80000010
        NK_CONFIG NK_CR_PART_0 + 0x90, 1
        NK_CONFIG NK_CR_COMMIT, 1

#define TILE(t)   (NK_SMEM_BASE + (t) * NK_SMEM_TILE_SIZE)
#define LOCAL     (TILE(0) + 0xa000)
#define REMOTE    (TILE(13) + 0xa000)
#define DRAIN     0x400
#define ROUNDS    16

/* s0 word, s1 drain, s2 word before the round, s3 the round's new value,
   s7 the AMO operand; a check branches to 75f on a wrong value */
        .macro  ROUND code, offset, init, prep, vtype, pair, check, next
        addi    s0, s8, \offset
        li      s2, \init
        sd      s2, 0(s0)
        li      s4, ROUNDS
71:     add     s3, s2, s7
        \prep
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v8, (s1)
        andi    t1, s4, 15
72:     beqz    t1, 73f
        addi    t1, t1, -1
        j       72b
73:     \vtype
        \pair
        \check
        \next
        addi    s4, s4, -1
        bnez    s4, 71b
        j       76f
75:     li      a0, \code
        j       nk_exit
76:
        .endm

        .macro  HOME code
        /* amoadd.d, then vle64.v of the word */
        ROUND   \code + 1, 0, 0x1000200030004000, "nop", \
                "vsetivli zero, 1, e64, m1, tu, mu", \
                "amoadd.d t0, s7, (s0); vle64.v v1, (s0)", \
                "bne t0, s2, 75f; vmv.x.s t5, v1; add t2, s2, s7; bne t5, t2, 75f", \
                "add s2, s2, s7"

        /* amoswap.w of the upper half, then vlse32.v over it */
        ROUND   \code + 2, 64, 0x0badcafe12345678, "addi a1, s0, 4; li a2, 8", \
                "vsetivli zero, 2, e32, m1, tu, mu", \
                "amoswap.w t0, s3, (a1); vlse32.v v1, (a1), a2", \
                "srai t2, s2, 32; bne t0, t2, 75f; vmv.x.s t5, v1; sext.w t2, s3; bne t5, t2, 75f", \
                "slli t2, s3, 32; slli t3, s2, 32; srli t3, t3, 32; or s2, t2, t3"

        /* amoxor.d, then vluxei64.v of the word */
        ROUND   \code + 3, 128, 0x7f6e5d4c3b2a1908, "nop", \
                "vsetivli zero, 1, e64, m1, tu, mu", \
                "amoxor.d t0, s7, (s0); vluxei64.v v1, (s0), v5", \
                "bne t0, s2, 75f; vmv.x.s t5, v1; xor t2, s2, s7; bne t5, t2, 75f", \
                "xor s2, s2, s7"

        /* LR and a successful SC, then vle64.v of the word */
        ROUND   \code + 4, 192, 0x0011223344556677, "nop", \
                "vsetivli zero, 1, e64, m1, tu, mu", \
                "lr.d t0, (s0); sc.d t1, s3, (s0); vle64.v v1, (s0)", \
                "bne t0, s2, 75f; bnez t1, 75f; vmv.x.s t5, v1; bne t5, s3, 75f", \
                "mv s2, s3"

        /* LR, vse32.v of the other half, and the SC fails */
        ROUND   \code + 5, 256, 0x55aa55aa00ff00ff, \
                "addi a1, s0, 4; vsetivli zero, 1, e32, m1, tu, mu; vmv.s.x v1, s3", \
                "vsetivli zero, 1, e32, m1, tu, mu", \
                "lr.d t0, (s0); vse32.v v1, (a1); sc.d t1, s3, (s0)", \
                "bne t0, s2, 75f; li t2, 1; bne t1, t2, 75f; ld t5, 0(s0); slli t2, s3, 32; slli t3, s2, 32; srli t3, t3, 32; or t2, t2, t3; bne t5, t2, 75f", \
                "mv s2, t2"

        /* the same with vsse32.v */
        ROUND   \code + 6, 320, 0x3300330033003300, \
                "addi a1, s0, 4; li a2, 16; vsetivli zero, 1, e32, m1, tu, mu; vmv.s.x v1, s3", \
                "vsetivli zero, 1, e32, m1, tu, mu", \
                "lr.d t0, (s0); vsse32.v v1, (a1), a2; sc.d t1, s3, (s0)", \
                "bne t0, s2, 75f; li t2, 1; bne t1, t2, 75f; ld t5, 0(s0); slli t2, s3, 32; slli t3, s2, 32; srli t3, t3, 32; or t2, t2, t3; bne t5, t2, 75f", \
                "mv s2, t2"

        /* amoadd.d, then vse64.v of the word */
        ROUND   \code + 7, 384, 0x6666777788889999, \
                "xor t4, s3, s7; vsetivli zero, 1, e64, m1, tu, mu; vmv.s.x v1, t4", \
                "vsetivli zero, 1, e64, m1, tu, mu", \
                "amoadd.d t0, s7, (s0); vse64.v v1, (s0)", \
                "bne t0, s2, 75f; ld t5, 0(s0); bne t5, t4, 75f", \
                "mv s2, t4"

        /* amoand.d, then vsuxei64.v of the word */
        ROUND   \code + 8, 448, 0x7ffffffffffffff0, \
                "vsetivli zero, 1, e64, m1, tu, mu; vmv.s.x v1, s3", \
                "vsetivli zero, 1, e64, m1, tu, mu", \
                "amoand.d t0, s7, (s0); vsuxei64.v v1, (s0), v5", \
                "bne t0, s2, 75f; ld t5, 0(s0); bne t5, s3, 75f", \
                "mv s2, s3"

        /* LR and a successful SC of the lower half, then vse32.v of the upper */
        ROUND   \code + 9, 512, 0x0123012301230123, \
                "addi a1, s0, 4; vsetivli zero, 1, e32, m1, tu, mu; vmv.s.x v1, s3", \
                "vsetivli zero, 1, e32, m1, tu, mu", \
                "lr.w t0, (s0); sc.w t1, s3, (s0); vse32.v v1, (a1)", \
                "sext.w t2, s2; bne t0, t2, 75f; bnez t1, 75f; ld t5, 0(s0); slli t2, s3, 32; slli t3, s3, 32; srli t3, t3, 32; or t2, t2, t3; bne t5, t2, 75f", \
                "mv s2, t2"
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s7, 0x0101010101010101
        vsetivli zero, 1, e64, m1, tu, mu
        vmv.v.i v5, 0

        li      s8, LOCAL
        addi    s1, s8, DRAIN
        HOME    0
        li      s8, REMOTE
        addi    s1, s8, DRAIN
        HOME    10

        /* ------------------------------------------------------------ a store over the end of tile 0 */
        li      s8, TILE(1)
        li      s1, LOCAL + DRAIN
        ROUND   21, -8, 0x2222333344445555, \
                "xor t4, s3, s7; vsetivli zero, 2, e64, m1, tu, mu; vmv.v.x v1, t4; addi a3, s8, -8", \
                "vsetivli zero, 2, e64, m1, tu, mu", \
                "amoadd.d t0, s7, (s0); vse64.v v1, (a3)", \
                "bne t0, s2, 75f; ld t5, 0(s0); bne t5, t4, 75f", \
                "mv s2, t4"
        li      s1, TILE(1) + 0xa000 + DRAIN
        ROUND   22, 0, 0x5555444433332222, \
                "xor t4, s3, s7; vsetivli zero, 2, e64, m1, tu, mu; vmv.v.x v1, t4; addi a3, s8, -8", \
                "vsetivli zero, 2, e64, m1, tu, mu", \
                "lr.d t0, (s0); sc.d t1, s3, (s0); vse64.v v1, (a3)", \
                "bne t0, s2, 75f; bnez t1, 75f; ld t5, 0(s0); bne t5, t4, 75f", \
                "mv s2, t4"

        li      a0, 0
        ret
