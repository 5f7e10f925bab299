/* ==========================================================================
 * vec_ord_amo_ports.S : vector access on each path, then LR, SC or AMO
 * ========================================================================== */
#include "nk_test.h"

/* Each vector access is followed at once by an atomic on a word it reached,
   on the local port, the remote port and the element engine. The buckets
   of vec_ord_war_paths slow the port that the pair meets, and the wait
   before the pair runs through 16 lengths. Element i of a round's data is
   i * s6 plus the round's tag s2. */
        NK_CONFIG NK_CR_PART_0 + 0x84, 0x80000040
        NK_CONFIG NK_CR_PART_0 + 0x88, 2
        NK_CONFIG NK_CR_PART_0 + 0x8c, 0x80000010
        NK_CONFIG NK_CR_PART_0 + 0x90, 1
        NK_CONFIG NK_CR_COMMIT, 1

#define TILE(t)   (NK_SMEM_BASE + (t) * NK_SMEM_TILE_SIZE)
#define LOCAL     (TILE(0) + 0x8000)
#define REMOTE    (TILE(11) + 0x8000)
#define DRAIN     0x400
#define ROUNDS    16

/* a1 the block, a3 the atomic's word, s1 drain, v16 the round's data. A
   check branches to 75f. */
        .macro  ROUND code, offset, prep, vtype, pair, check
        addi    a1, s8, \offset
        li      s2, 0x200
        li      s4, ROUNDS
71:     add     s2, s2, s7
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v16
        vmul.vx v16, v16, s6
        vadd.vx v16, v16, s2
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
        addi    s4, s4, -1
        bnez    s4, 71b
        j       76f
75:     li      a0, \code
        j       nk_exit
76:
        .endm

#define E64       "vsetivli zero, 8, e64, m1, tu, mu"

        .macro  HOME code
        /* unit-stride store, then amoadd.d of word 3 */
        ROUND   \code + 1, 0, "addi a3, a1, 24", E64, \
                "vse64.v v16, (a1); amoadd.d t0, s7, (a3)", \
                "li t2, 3; mul t2, t2, s6; add t2, t2, s2; bne t0, t2, 75f; ld t5, 24(a1); add t2, t2, s7; bne t5, t2, 75f"

        /* strided store, then amoswap.w of the upper half of element 2 */
        ROUND   \code + 2, 128, "addi a3, a1, 36; li a2, 16", "vsetivli zero, 4, e64, m1, tu, mu", \
                "vsse64.v v16, (a1), a2; amoswap.w t0, s7, (a3)", \
                "li t2, 2; mul t2, t2, s6; add t2, t2, s2; srai t2, t2, 32; bne t0, t2, 75f"

        /* indexed store in reverse order, then LR and SC of word 5 */
        ROUND   \code + 3, 256, "addi a3, a1, 40", E64, \
                "vsuxei64.v v16, (a1), v5; lr.d t0, (a3); sc.d t1, s7, (a3)", \
                "li t2, 2; mul t2, t2, s6; add t2, t2, s2; bne t0, t2, 75f; bnez t1, 75f; ld t5, 40(a1); bne t5, s7, 75f"

        /* unit-stride load, then amoadd.d of word 4 */
        ROUND   \code + 4, 384, "vse64.v v16, (a1); addi a3, a1, 32", E64, \
                "vle64.v v1, (a1); amoadd.d t0, s7, (a3)", \
                "li t2, 4; mul t2, t2, s6; add t2, t2, s2; bne t0, t2, 75f; vslidedown.vi v2, v1, 4; vmv.x.s t5, v2; bne t5, t2, 75f"

        /* strided load, then amoxor.d of word 6 */
        ROUND   \code + 5, 512, "vse64.v v16, (a1); addi a3, a1, 48; li a2, 8", E64, \
                "vlse64.v v1, (a1), a2; amoxor.d t0, s7, (a3)", \
                "li t2, 6; mul t2, t2, s6; add t2, t2, s2; bne t0, t2, 75f; vslidedown.vi v2, v1, 6; vmv.x.s t5, v2; bne t5, t2, 75f"

        /* indexed load of a permutation, then LR and SC of word 2 */
        ROUND   \code + 6, 640, "vse64.v v16, (a1); addi a3, a1, 16", E64, \
                "vluxei64.v v1, (a1), v4; lr.d t0, (a3); sc.d t1, s7, (a3)", \
                "li t2, 2; mul t2, t2, s6; add t2, t2, s2; bne t0, t2, 75f; bnez t1, 75f; vslidedown.vi v2, v1, 3; vmv.x.s t5, v2; bne t5, t2, 75f"

        /* misaligned byte store, then amoadd.w of a word inside it */
        ROUND   \code + 7, 768, \
                "addi a3, a1, 24; addi a6, a1, 4; srli t3, s2, 8; vsetvli zero, a4, e8, m1, tu, mu; vid.v v18; vadd.vx v18, v18, t3", \
                "vsetvli zero, a4, e8, m1, tu, mu", \
                "vse8.v v18, (a6); amoadd.w t0, s7, (a3)", \
                "addi t2, t3, 23; andi t2, t2, 255; addi t6, t3, 22; andi t6, t6, 255; slli t2, t2, 8; or t2, t2, t6; addi t6, t3, 21; andi t6, t6, 255; slli t2, t2, 8; or t2, t2, t6; addi t6, t3, 20; andi t6, t6, 255; slli t2, t2, 8; or t2, t2, t6; sext.w t2, t2; bne t0, t2, 75f"
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s6, 0x1000000000000001
        li      s7, 0x0000010000000100
        li      a4, 64

        /* v4 a permutation of the eight words, v5 the words in reverse */
        vsetivli zero, 8, e64, m1, tu, mu
        la      t0, permutation
        vle64.v v4, (t0)
        vid.v   v5
        vrsub.vi v5, v5, 7
        vsll.vi v5, v5, 3

        li      s8, LOCAL
        addi    s1, s8, DRAIN
        HOME    0
        li      s8, REMOTE
        addi    s1, s8, DRAIN
        HOME    10

        /* ------------------------------------------------------------ the end of tile 0 */
        /* The deferred accesses reach words 0 to 3 on the local port and words
           4 to 7 on the remote port. */
        li      s8, TILE(1) - 32
        li      s1, LOCAL + DRAIN
        ROUND   21, 0, "addi a3, a1, 24", E64, \
                "vse64.v v16, (a1); amoor.d t0, s7, (a3)", \
                "li t2, 3; mul t2, t2, s6; add t2, t2, s2; bne t0, t2, 75f"
        li      s1, TILE(1) + 0xa000 + DRAIN
        ROUND   22, 0, "addi a3, a1, 32", E64, \
                "vse64.v v16, (a1); amoadd.d t0, s7, (a3)", \
                "li t2, 4; mul t2, t2, s6; add t2, t2, s2; bne t0, t2, 75f"
        ROUND   23, 0, "vse64.v v16, (a1); addi a3, a1, 40", E64, \
                "vle64.v v1, (a1); lr.d t0, (a3); sc.d t1, s7, (a3)", \
                "li t2, 5; mul t2, t2, s6; add t2, t2, s2; bne t0, t2, 75f; bnez t1, 75f; vslidedown.vi v2, v1, 5; vmv.x.s t5, v2; bne t5, t2, 75f"

        li      a0, 0
        ret

        .data
        .balign 64
permutation:
        .dword  40, 0, 56, 16, 8, 48, 24, 32
