/* ==========================================================================
 * vec_ord_ports.S : vector accesses of shared bytes on different paths
 * ========================================================================== */
#include "nk_test.h"

/* Each pair reaches the same bytes on two paths of the vector unit: the
   local or the remote port for a unit-stride access, the element engine for
   a strided, indexed or deferred one. Partition 0 gets a tile-port bucket
   of one word refilled at 1/4 word a cycle and an NI bucket of two flits
   refilled at 1/4 flit a cycle, a vector store to the same home empties the
   bucket before each round, and the wait before the pair runs through eight
   lengths. Element i of a round's data is i * s6 plus the round's tag. */
        NK_CONFIG NK_CR_PART_0 + 0x84, 0x80000040
        NK_CONFIG NK_CR_PART_0 + 0x88, 2
        NK_CONFIG NK_CR_PART_0 + 0x8c, 0x80000040
        NK_CONFIG NK_CR_PART_0 + 0x90, 1
        NK_CONFIG NK_CR_COMMIT, 1

#define TILE(t)   (NK_SMEM_BASE + (t) * NK_SMEM_TILE_SIZE)
#define LOCAL     (TILE(0) + 0x9000)
#define REMOTE    (TILE(6) + 0x9000)
#define DRAIN     0x480
#define ROUNDS    8

/* a1 the bytes of the pair, s1 drain, s2 the tag before the round, s3 the
   round's tag; v16 takes the round's data, v17 a second store's, v24 the
   expected group, v1 the loaded one. A check branches to 75f. */
        .macro  ROUND code, offset, prep, vtype, pair, check, next
        addi    a1, s8, \offset
        li      s2, 0x100
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v16
        vmul.vx v16, v16, s6
        vadd.vx v16, v16, s2
        andi    t0, a1, -8
        vse64.v v16, (t0)
        li      s4, ROUNDS
71:     add     s3, s2, s7
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v16
        vmul.vx v16, v16, s6
        vadd.vx v16, v16, s3
        vadd.vx v17, v16, s7
        vid.v   v24
        vmul.vx v24, v24, s6
        \prep
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v8, (s1)
        slli    t1, s4, 1
        andi    t1, t1, 15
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

#define E64       "vsetivli zero, 8, e64, m1, tu, mu"
#define E64_HALF  "vsetivli zero, 4, e64, m1, tu, mu"
#define SAME      "vmsne.vv v0, v1, v24; vcpop.m t5, v0; bnez t5, 75f"
#define RELOAD    "vle64.v v1, (a1); vmsne.vv v0, v1, v24; vcpop.m t5, v0; bnez t5, 75f"
#define NEW       "vadd.vx v24, v24, s3"
#define OLD       "vadd.vx v24, v24, s2"
#define SECOND    "vadd.vx v24, v24, s3; vadd.vx v24, v24, s7"

        .macro  HOME code
        /* unit-stride store, strided load over the same words */
        ROUND   \code + 1, 0, NEW, E64, "vse64.v v16, (a1); vlse64.v v1, (a1), a2", SAME, "mv s2, s3"

        /* strided store, unit-stride load */
        ROUND   \code + 2, 128, NEW, E64, "vsse64.v v16, (a1), a2; vle64.v v1, (a1)", SAME, "mv s2, s3"

        /* unit-stride store, indexed load of a permutation */
        ROUND   \code + 3, 256, "vsrl.vi v24, v4, 3; vmul.vx v24, v24, s6; vadd.vx v24, v24, s3", E64, \
                "vse64.v v16, (a1); vluxei64.v v1, (a1), v4", SAME, "mv s2, s3"

        /* indexed store in reverse order, unit-stride load */
        ROUND   \code + 4, 384, "vrsub.vi v24, v25, 7; vmul.vx v24, v24, s6; vadd.vx v24, v24, s3", E64, \
                "vsuxei64.v v16, (a1), v5; vle64.v v1, (a1)", SAME, "mv s2, s3"

        /* unit-stride load, then strided store over it */
        ROUND   \code + 5, 512, OLD, E64, "vle64.v v1, (a1); vsse64.v v16, (a1), a2", SAME, "mv s2, s3"

        /* strided load, then unit-stride store over it */
        ROUND   \code + 6, 640, OLD, E64, "vlse64.v v1, (a1), a2; vse64.v v16, (a1)", SAME, "mv s2, s3"

        /* strided store, then unit-stride store of the same words */
        ROUND   \code + 7, 768, SECOND, E64, "vsse64.v v16, (a1), a2; vse64.v v17, (a1)", RELOAD, \
                "add s2, s3, s7"

        /* unit-stride store, then indexed store of the same words */
        ROUND   \code + 8, 896, SECOND, E64, "vse64.v v16, (a1); vsoxei64.v v17, (a1), v6", RELOAD, \
                "add s2, s3, s7"

        /* misaligned unit-stride store of 64 bytes, then a strided byte load */
        ROUND   \code + 9, 1044, \
                "srli t2, s3, 8; vsetvli zero, a4, e8, m1, tu, mu; vid.v v18; vadd.vx v18, v18, t2; vmv.v.v v24, v18", \
                "vsetvli zero, a4, e8, m1, tu, mu", "vse8.v v18, (a1); vlse8.v v1, (a1), a5", SAME, "mv s2, s3"
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s6, 0x1000000000000001
        li      s7, 0x0000010000000100
        li      a2, 8
        li      a4, 64
        li      a5, 1

        /* v4 a permutation of the eight words, v5 the words in reverse,
           v6 the words in order, v25 the element index */
        vsetivli zero, 8, e64, m1, tu, mu
        la      t0, permutation
        vle64.v v4, (t0)
        vid.v   v25
        vsll.vi v6, v25, 3
        vrsub.vi v5, v25, 7
        vsll.vi v5, v5, 3

        li      s8, LOCAL
        addi    s1, s8, DRAIN
        HOME    0
        li      s8, REMOTE
        addi    s1, s8, DRAIN
        HOME    10
        la      s8, dram_area
        addi    s1, s8, DRAIN
        HOME    20

        /* ------------------------------------------------------------ the end of tile 0 */
        /* The deferred store reaches its first half on the local port and its
           second half on the remote port, and unit-stride loads of either
           half follow on those ports. */
        li      s8, TILE(1) - 32
        li      s9, TILE(1)
        li      s1, LOCAL + DRAIN
        ROUND   31, 0, NEW, E64, "vse64.v v16, (a1); vsetivli zero, 4, e64, m1, tu, mu; vle64.v v1, (a1)", \
                SAME, "mv s2, s3"
        li      s1, TILE(1) + 0x9000 + DRAIN
        ROUND   32, 0, "vadd.vx v26, v24, s3; vslidedown.vi v24, v26, 4", E64, \
                "vse64.v v16, (a1); vsetivli zero, 4, e64, m1, tu, mu; vle64.v v1, (s9)", SAME, "mv s2, s3"
        li      s1, LOCAL + DRAIN
        ROUND   33, 0, OLD, E64_HALF, "vle64.v v1, (a1); vsetivli zero, 8, e64, m1, tu, mu; vse64.v v16, (a1)", \
                "vsetivli zero, 4, e64, m1, tu, mu; vmsne.vv v0, v1, v24; vcpop.m t5, v0; bnez t5, 75f", "mv s2, s3"

        li      a0, 0
        ret

        .data
        .balign 64
permutation:
        .dword  40, 0, 56, 16, 8, 48, 24, 32
        .balign 4096
dram_area:
        .zero   4096
