/* ==========================================================================
 * vec_ord_fence_ports.S : vector data on every path, FENCE, then a flag
 * ========================================================================== */
#include "nk_test.h"

/* Hart 0 writes six parts of each round's data with vector stores on every
   path: the local port (its own tile), the remote port (tile 5 and DRAM)
   and the element engine (a strided store into tile 9, a unit-stride store
   over the end of tile 0 and an indexed store into DRAM). It orders them
   with FENCE and raises a flag, scalar or vector, in the reader's, its own
   or a third tile, then waits for the acknowledgment. Hart 9 waits for the
   flag and reads every part with vector loads on other paths, and two
   elements with scalar loads. Hart 0's partition has an NI bucket of two
   flits refilled at 1/4 flit a cycle, so its remote data is still on its
   way while a flag in its own tile could be written at once. Hart 9 is in
   partition 1, without regulation. Element i of part p holds i * s6 +
   (tag << 4) + p, the tag being variant << 4 | round. */
        NK_CONFIG NK_CR_TILE_PART, 0x40000
        NK_CONFIG NK_CR_PART_0 + 0x100, 0
        NK_CONFIG NK_CR_PART_0 + 0x104, 0xfffffff
        NK_CONFIG NK_CR_PART_0 + 0x108, 7
        NK_CONFIG NK_CR_PART_0 + 0x84, 0x80000040
        NK_CONFIG NK_CR_PART_0 + 0x88, 2
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x201

#define READER    9
#define TILE(t)   (NK_SMEM_BASE + (t) * NK_SMEM_TILE_SIZE)
#define PART0     (TILE(0) + 0x7000)
#define PART1     (TILE(5) + 0x7000)
#define PART3     (TILE(READER) + 0x7000)
#define PART4     (TILE(1) - 32)
#define FLAG_R    (TILE(READER) + 0x7c00)
#define FLAG_W    (TILE(0) + 0x7c00)
#define FLAG_T    (TILE(14) + 0x7c00)
#define ACK       (TILE(0) + 0x7800)
#define START     (TILE(READER) + 0x7d00)
#define GO        0x4a7
#define ROUNDS    4

        .macro  VARIANT id, order, vector_flag, flag, vector_poll
        li      s5, \id
        li      s7, \flag
        bnez    s10, 81f
        WRITER  "\order", \vector_flag
        j       82f
81:     READ    \vector_poll
82:
        .endm

/* ==========================================================================
 * Writer, hart 0
 * ========================================================================== */
        .macro  WRITER order, vector_flag
        li      s3, 1
91:     slli    t4, s5, 4
        or      t4, t4, s3
        slli    t2, t4, 4
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v16
        vmul.vx v16, v16, s6
        vadd.vx v16, v16, t2
        li      a1, PART0
        vse64.v v16, (a1)
        vadd.vi v17, v16, 1
        li      a1, PART1
        vse64.v v17, (a1)
        vadd.vi v18, v16, 2
        la      a1, dram_data
        vse64.v v18, (a1)
        vadd.vi v19, v16, 3
        li      a1, PART3
        li      a2, 16
        vsse64.v v19, (a1), a2
        vadd.vi v20, v16, 4
        li      a1, PART4
        vse64.v v20, (a1)
        vadd.vi v21, v16, 5
        la      a1, dram_data + 256
        vsuxei64.v v21, (a1), v5
        \order
        .if     \vector_flag
        vsetivli zero, 1, e64, m1, tu, mu
        vmv.s.x v22, t4
        vse64.v v22, (s7)
        .else
        sd      t4, 0(s7)
        .endif

        /* acknowledgment */
92:     ld      t5, 0(s9)
        bne     t5, t4, 92b
        addi    s3, s3, 1
        li      t6, ROUNDS
        bleu    s3, t6, 91b
        .endm

/* ==========================================================================
 * Reader, hart 9
 * ========================================================================== */
        .macro  CHECK part
        vmsne.vv v0, v1, v26
        vcpop.m t5, v0
        li      a0, \part
        bnez    t5, stale
        .endm

        .macro  READ vector_poll
        li      s3, 1
93:     slli    t4, s5, 4
        or      t4, t4, s3
        .if     \vector_poll
        vsetivli zero, 1, e64, m1, tu, mu
94:     vle64.v v2, (s7)
        vmv.x.s t5, v2
        bne     t5, t4, 94b
        .else
94:     ld      t5, 0(s7)
        bne     t5, t4, 94b
        .endif
        fence   r, r
        slli    t2, t4, 4
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v24
        vmul.vx v24, v24, s6
        vadd.vx v24, v24, t2

        li      a1, PART0
        vle64.v v1, (a1)
        vmv.v.v v26, v24
        CHECK   0
        li      a1, PART1
        li      a2, 8
        vlse64.v v1, (a1), a2
        vadd.vi v26, v24, 1
        CHECK   1
        la      a1, dram_data
        vluxei64.v v1, (a1), v6
        vadd.vi v26, v24, 2
        CHECK   2
        li      a1, PART3
        li      a2, 16
        vlse64.v v1, (a1), a2
        vadd.vi v26, v24, 3
        CHECK   3
        li      a1, PART4
        vle64.v v1, (a1)
        vadd.vi v26, v24, 4
        CHECK   4
        la      a1, dram_data + 256
        vle64.v v1, (a1)
        vrsub.vi v26, v25, 7
        vmul.vx v26, v26, s6
        vadd.vx v26, v26, t2
        vadd.vi v26, v26, 5
        CHECK   5

        /* element 7 of part 0 and element 0 of part 2 */
        li      a1, PART0
        ld      t5, 56(a1)
        li      t6, 7
        mul     t6, t6, s6
        add     t6, t6, t2
        li      a0, 6
        bne     t5, t6, stale
        la      a1, dram_data
        ld      t5, 0(a1)
        addi    t6, t2, 2
        li      a0, 7
        bne     t5, t6, stale

        fence   rw, rw
        sd      t4, 0(s9)
        addi    s3, s3, 1
        li      t6, ROUNDS
        bleu    s3, t6, 93b
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, ra
        li      s6, 0x1000000000000001
        li      s9, ACK

        /* v5 the words of a block in reverse, v6 in order, v25 the index */
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v25
        vsll.vi v6, v25, 3
        vrsub.vi v5, v25, 7
        vsll.vi v5, v5, 3

        li      t0, READER
        sub     s10, a0, t0
        seqz    s10, s10
        li      t1, GO
        li      t0, START
        bnez    s10, 1f
        li      t2, FLAG_R
        sd      zero, 0(t2)
        li      t2, FLAG_W
        sd      zero, 0(t2)
        li      t2, FLAG_T
        sd      zero, 0(t2)
        sd      zero, 0(s9)
        fence
        sd      t1, 0(t0)
        j       2f
1:      ld      t2, 0(t0)
        bne     t2, t1, 1b
2:
        /* ------------------------------------------------------------ fence, flag kind and place */
        VARIANT 1, "fence w, w", 0, FLAG_R, 0
        VARIANT 2, "fence rw, rw", 1, FLAG_W, 0
        VARIANT 3, "fence", 1, FLAG_R, 0
        VARIANT 4, "fence w, w", 1, FLAG_T, 0
        VARIANT 5, "fence rw, rw", 0, FLAG_W, 1

        mv      ra, s11
        li      a0, 0
        ret

/* a0 holds the part; the variant is added */
stale:
        slli    t6, s5, 4
        add     a0, a0, t6
        j       nk_exit

        .data
        .balign 4096
dram_data:
        .zero   512
