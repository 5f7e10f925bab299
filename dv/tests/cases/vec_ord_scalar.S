/* ==========================================================================
 * vec_ord_scalar.S : scalar and vector accesses of one hart, one area
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

#define LOCAL     (NK_SMEM_BASE + 0x8000)
#define REMOTE    (NK_SMEM_BASE + 9 * NK_SMEM_TILE_SIZE + 0x8000)
#define AREA      1024

/* Every case has its own 64-byte block of the area, so each starts from the
   fill and a wrong order shows as a load value or a final memory byte that
   differs from the model. Each access follows the one it must be ordered
   behind with no instruction between them. */

        .macro  FILL
        vsetvli t0, zero, e16, m8, tu, mu
        vid.v   v8
        vadd.vx v8, v8, s5
        vse16.v v8, (s0)
        vadd.vx v8, v8, t0
        addi    t1, s0, AREA / 2
        vse16.v v8, (t1)
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        KEEP_INIT
        li      s4, 0
        li      s5, 0x3100
        la      a5, indices

        .irp    area, LOCAL, REMOTE, dram_area
        .ifc    \area, dram_area
        la      s0, dram_area
        .else
        li      s0, \area
        .endif
        FILL
        addi    s5, s5, 0x110

        /* ------------------------------------------------------------ vector store, then scalar load */
        /* unit-stride e64, same, last and next word */
        vsetivli zero, 4, e64, m1, tu, mu
        li      t1, 0x0123456789abcdef
        vmv.v.x v1, t1
        vse64.v v1, (s0)
        ld      t0, 8(s0)
        NK_EXPECT t0, 0x0123456789abcdef, 1
        vadd.vi v1, v1, 1
        vse64.v v1, (s0)
        lw      t0, 28(s0)
        NK_EXPECT t0, 0x01234567, 2
        vadd.vi v1, v1, 1
        vse64.v v1, (s0)
        ld      t0, 32(s0)
        add     s4, s4, t0
        vadd.vi v1, v1, 1
        vse64.v v1, (s0)
        lbu     t0, 31(s0)
        NK_EXPECT t0, 0x01, 3

        /* bytes 3 to 7 of a word at e8, then loads over and beside them */
        addi    a1, s0, 64 + 3
        vsetivli zero, 5, e8, m1, tu, mu
        vmv.v.i v2, -3
        vse8.v  v2, (a1)
        ld      t0, 64(s0)
        add     s4, s4, t0
        vadd.vi v2, v2, 1
        vse8.v  v2, (a1)
        lh      t0, 66(s0)
        add     s4, s4, t0
        vadd.vi v2, v2, 1
        vse8.v  v2, (a1)
        lbu     t0, 66(s0)
        add     s4, s4, t0
        vadd.vi v2, v2, 1
        vse8.v  v2, (a1)
        lw      t0, 72(s0)
        add     s4, s4, t0

        /* strided e16, stride 6: an element, a gap inside the range, a word across one */
        addi    a1, s0, 128
        li      a2, 6
        vsetivli zero, 6, e16, m1, tu, mu
        vid.v   v3
        vadd.vi v3, v3, 9
        vsse16.v v3, (a1), a2
        lh      t0, 140(s0)
        NK_EXPECT t0, 11, 4
        vadd.vi v3, v3, 8
        vsse16.v v3, (a1), a2
        lhu     t0, 132(s0)
        add     s4, s4, t0
        vadd.vi v3, v3, 8
        vsse16.v v3, (a1), a2
        lw      t0, 144(s0)
        add     s4, s4, t0
        vadd.vi v3, v3, 8
        vsse16.v v3, (a1), a2
        ld      t0, 160(s0)
        add     s4, s4, t0

        /* indexed e32: an element, a word between elements, a double over the last */
        addi    a1, s0, 192
        vsetivli zero, 4, e32, m1, tu, mu
        vle32.v v4, (a5)
        vid.v   v5
        vadd.vi v5, v5, 7
        vsuxei32.v v5, (a1), v4
        lw      t0, 208(s0)
        NK_EXPECT t0, 9, 5
        vadd.vi v5, v5, 4
        vsoxei32.v v5, (a1), v4
        lw      t0, 200(s0)
        add     s4, s4, t0
        vadd.vi v5, v5, 4
        vsuxei32.v v5, (a1), v4
        ld      t0, 248(s0)
        add     s4, s4, t0

        /* masked e16: an inactive element keeps its bytes */
        addi    a1, s0, 256
        li      t1, 0x5555
        vsetivli zero, 1, e16, m1, tu, mu
        vmv.s.x v0, t1
        vsetivli zero, 16, e16, m1, tu, mu
        vmv.v.i v6, -7
        vse16.v v6, (a1), v0.t
        lh      t0, 260(s0)
        NK_EXPECT t0, -7, 6
        vadd.vi v6, v6, 1
        vse16.v v6, (a1), v0.t
        lhu     t0, 258(s0)
        add     s4, s4, t0
        vadd.vi v6, v6, 1
        vse16.v v6, (a1), v0.t
        ld      t0, 264(s0)
        add     s4, s4, t0

        /* negative stride e64: a word between the elements, then an element */
        addi    a1, s0, 352
        li      a2, -16
        vsetivli zero, 3, e64, m1, tu, mu
        vmv.v.i v7, 5
        vsse64.v v7, (a1), a2
        ld      t0, 328(s0)
        add     s4, s4, t0
        vadd.vi v7, v7, 1
        vsse64.v v7, (a1), a2
        ld      t0, 336(s0)
        NK_EXPECT t0, 6, 7

        /* ------------------------------------------------------------ scalar store, then vector load */
        vsetivli zero, 4, e64, m1, tu, mu
        li      t1, 0x7766554433221100
        sd      t1, 392(s0)
        addi    a1, s0, 384
        vle64.v v9, (a1)
        KEEP    v9
        sb      t1, 411(s0)
        vsetivli zero, 8, e8, m1, tu, mu
        addi    a1, s0, 408
        vle8.v  v10, (a1)
        KEEP    v10
        sw      t1, 420(s0)
        li      a2, 8
        addi    a1, s0, 412
        vsetivli zero, 3, e32, m1, tu, mu
        vlse32.v v11, (a1), a2
        KEEP    v11
        sh      t1, 438(s0)
        vsetivli zero, 8, e8, m1, tu, mu
        addi    a1, a5, 16
        vle8.v  v12, (a1)
        addi    a1, s0, 384
        vsetivli zero, 8, e16, m1, tu, mu
        vluxei8.v v13, (a1), v12
        KEEP    v13
        sd      t1, 440(s0)
        vsetivli zero, 6, e8, m1, tu, mu
        addi    a1, s0, 448
        vle8.v  v14, (a1)
        KEEP    v14

        /* ------------------------------------------------------------ vector load, then scalar store */
        vsetivli zero, 4, e64, m1, tu, mu
        addi    a1, s0, 512
        vle64.v v15, (a1)
        sd      zero, 520(s0)
        KEEP    v15
        li      a2, 10
        vsetivli zero, 4, e16, m1, tu, mu
        vlse16.v v16, (a1), a2
        sh      zero, 542(s0)
        KEEP    v16
        vsetivli zero, 4, e64, m1, tu, mu
        addi    a1, a5, 32
        vle64.v v17, (a1)
        addi    a1, s0, 512
        vluxei64.v v18, (a1), v17
        sb      zero, 560(s0)
        KEEP    v18

        /* ------------------------------------------------------------ scalar load, then vector store */
        ld      t2, 576(s0)
        vsetivli zero, 2, e64, m1, tu, mu
        vmv.v.i v19, -1
        addi    a1, s0, 576
        vse64.v v19, (a1)
        lhu     t3, 586(s0)
        vsetivli zero, 4, e8, m1, tu, mu
        addi    a1, s0, 585
        vse8.v  v19, (a1)
        add     s4, s4, t2
        add     s4, s4, t3
        ld      t0, 576(s0)
        NK_EXPECT t0, -1, 8

        /* ------------------------------------------------------------ write after write */
        /* vector word, then bytes of it */
        vsetivli zero, 4, e64, m1, tu, mu
        li      t1, 0x1111111111111111
        vmv.v.x v20, t1
        addi    a1, s0, 640
        vse64.v v20, (a1)
        sb      zero, 649(s0)
        sh      zero, 670(s0)
        ld      t0, 648(s0)
        NK_EXPECT t0, 0x1111111111110011, 9
        /* scalar word, then vector bytes of it */
        li      t1, -1
        sd      t1, 704(s0)
        addi    a1, s0, 706
        vsetivli zero, 3, e8, m1, tu, mu
        vmv.v.i v21, 0
        vse8.v  v21, (a1)
        ld      t0, 704(s0)
        NK_EXPECT t0, 0xffffff000000ffff, 10
        /* masked vector words, a scalar word over them, vector half words again */
        li      t1, 0xa5
        vsetivli zero, 1, e8, m1, tu, mu
        vmv.s.x v0, t1
        vsetivli zero, 8, e32, m1, tu, mu
        vmv.v.i v22, 3
        addi    a1, s0, 768
        vse32.v v22, (a1), v0.t
        sd      zero, 768(s0)
        addi    a1, s0, 772
        vsetivli zero, 2, e16, m1, tu, mu
        vmv.v.i v23, 9
        vse16.v v23, (a1)
        ld      t0, 768(s0)
        NK_EXPECT t0, 0x0009000900000000, 11
        /* indexed, scalar, strided */
        vsetivli zero, 4, e64, m1, tu, mu
        addi    a1, a5, 32
        vle64.v v24, (a1)
        vmv.v.i v25, 12
        addi    a1, s0, 832
        vsuxei64.v v25, (a1), v24
        sd      zero, 832(s0)
        li      a2, 12
        vsetivli zero, 4, e32, m1, tu, mu
        vmv.v.i v26, 13
        vsse32.v v26, (a1), a2
        ld      t0, 832(s0)
        NK_EXPECT t0, 13, 12

        /* ------------------------------------------------------------ four accesses in a chain */
        addi    a1, s0, 896
        vsetivli zero, 16, e8, m1, tu, mu
        vid.v   v27
        vse8.v  v27, (a1)
        lw      t0, 900(s0)
        sw      t0, 904(s0)
        vle8.v  v28, (a1)
        ld      t1, 904(s0)
        KEEP    v28
        NK_EXPECT t0, 0x07060504, 13
        add     s4, s4, t1
        .endr

        KEEP_CHECK
        /* the running sum passes the retire comparison */
        mv      a0, zero
        ret

        .data
        .balign 64
/* e32 byte offsets for the scatter, e8 half-word offsets for vluxei8, e64
   offsets for vluxei64 */
indices:
        .word   28, 4, 16, 56
        .byte   0, 54, 2, 52, 4, 50, 6, 48
        .zero   8
        .dword  40, 8, 48, 0
        .balign 64
dram_area:
        .zero   AREA

        KEEP_AREA 3 * 11 * 64
