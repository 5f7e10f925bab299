/* ==========================================================================
 * vec_ord_war_paths.S : scalar load, then vector store of its bytes
 * ========================================================================== */
#include "nk_test.h"

/* Partition 0 gets a tile-port bucket of one word refilled at 1/16 word a
   cycle and an NI bucket of two flits refilled at 1/4 flit a cycle. A
   vector store of eight words to the same home empties the bucket that the
   pair meets, so the scalar load still waits for its tokens when the vector
   store reaches the same port. The wait before the pair runs through 16
   lengths, one per round. */
        NK_CONFIG NK_CR_PART_0 + 0x84, 0x80000040
        NK_CONFIG NK_CR_PART_0 + 0x88, 2
        NK_CONFIG NK_CR_PART_0 + 0x8c, 0x80000010
        NK_CONFIG NK_CR_PART_0 + 0x90, 1
        NK_CONFIG NK_CR_COMMIT, 1

#define TILE(t)   (NK_SMEM_BASE + (t) * NK_SMEM_TILE_SIZE)
#define LOCAL     (TILE(0) + 0xb000)
#define REMOTE    (TILE(10) + 0xb000)
#define DRAIN     0x400
#define ROUNDS    16

/* ==========================================================================
 * One case: ROUNDS rounds of the scalar load right before the vector store
 * that replaces the whole word at s0 with s3
 * ========================================================================== */
/* s0 word, s1 drain, s2 word before the round, s3 after, s4 rounds left,
   s7 the step between rounds; t2 takes the expected loaded value */
        .macro  CASE code, offset, init, prep, vtype, load, store, expect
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
        \load
        \store
        \expect
        beq     t0, t2, 74f
        li      a0, \code
        j       nk_exit
74:     mv      s2, s3
        addi    s4, s4, -1
        bnez    s4, 71b
        .endm

/* Every path of the vector unit for one home at s8, drain at s1. Codes are
   the home's base plus the case. */
        .macro  HOME code
        vsetivli zero, 4, e16, m1, tu, mu
        la      t0, halves
        vle16.v v4, (t0)
        li      t0, 2
        vsetivli zero, 1, e8, m1, tu, mu
        vmv.s.x v0, t0
        li      a2, 16

        /* ld, then vse64.v of the word */
        CASE    \code + 1, 0, 0x1111222233334444, \
                "vsetivli zero, 1, e64, m1, tu, mu; vmv.s.x v1, s3", \
                "vsetivli zero, 1, e64, m1, tu, mu", \
                "ld t0, 0(s0)", "vse64.v v1, (s0)", "mv t2, s2"

        /* lwu of the upper half, then vse8.v of the word */
        CASE    \code + 2, 72, 0x0123456789abcdef, \
                "vsetivli zero, 1, e64, m1, tu, mu; vmv.s.x v1, s3", \
                "vsetivli zero, 8, e8, m1, tu, mu", \
                "lwu t0, 4(s0)", "vse8.v v1, (s0)", "srli t2, s2, 32"

        /* lhu, then vsse64.v of this word and one 16 bytes on */
        CASE    \code + 3, 144, 0x7766554433221100, \
                "vsetivli zero, 2, e64, m1, tu, mu; vmv.v.x v1, s3", \
                "vsetivli zero, 2, e64, m1, tu, mu", \
                "lhu t0, 2(s0)", "vsse64.v v1, (s0), a2", "srli t2, s2, 16; slli t2, t2, 48; srli t2, t2, 48"

        /* lbu, then vsuxei16.v of the four halves of the word */
        CASE    \code + 4, 216, 0x0f1e2d3c4b5a6978, \
                "vsetivli zero, 1, e64, m1, tu, mu; vmv.s.x v1, s3", \
                "vsetivli zero, 4, e16, m1, tu, mu", \
                "lbu t0, 5(s0)", "vsuxei16.v v1, (s0), v4", "srli t2, s2, 40; andi t2, t2, 0xff"

        /* ld, then a masked vse64.v whose only active element is the word */
        CASE    \code + 5, 288, 0x5a5a0000a5a5ffff, \
                "vsetivli zero, 2, e64, m1, tu, mu; vmv.v.x v1, s3; addi a3, s0, -8", \
                "vsetivli zero, 2, e64, m1, tu, mu", \
                "ld t0, 0(s0)", "vse64.v v1, (a3), v0.t", "mv t2, s2"

        /* lw, then vsoxei16.v, sign extended */
        CASE    \code + 6, 360, 0x00000000fedcba98, \
                "vsetivli zero, 1, e64, m1, tu, mu; vmv.s.x v1, s3", \
                "vsetivli zero, 4, e16, m1, tu, mu", \
                "lw t0, 0(s0)", "vsoxei16.v v1, (s0), v4", "sext.w t2, s2"
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s7, 0x0101010101010101

        li      s8, LOCAL
        addi    s1, s8, DRAIN
        HOME    0
        li      s8, REMOTE
        addi    s1, s8, DRAIN
        HOME    10
        la      s8, dram_area
        addi    s1, s8, DRAIN
        HOME    20

        /* ------------------------------------------------------------ a store over the end of tile 0 */
        /* The deferred store reaches the local word on the local port and the
           remote word on the remote port. */
        li      s8, TILE(1)
        li      s1, LOCAL + DRAIN
        CASE    31, -8, 0x1234123412341234, \
                "vsetivli zero, 2, e64, m1, tu, mu; vmv.v.x v1, s3; addi a3, s0, 0", \
                "vsetivli zero, 2, e64, m1, tu, mu", \
                "ld t0, 0(s0)", "vse64.v v1, (a3)", "mv t2, s2"
        li      s1, TILE(1) + 0xb000 + DRAIN
        CASE    32, 0, 0x4321432143214321, \
                "vsetivli zero, 2, e64, m1, tu, mu; vmv.v.x v1, s3; addi a3, s0, -8", \
                "vsetivli zero, 2, e64, m1, tu, mu", \
                "ld t0, 0(s0)", "vse64.v v1, (a3)", "mv t2, s2"

        li      a0, 0
        ret

        .data
        .balign 64
halves:
        .hword  0, 2, 4, 6
        .balign 4096
dram_area:
        .zero   4096
