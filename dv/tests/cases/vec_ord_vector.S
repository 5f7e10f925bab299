/* ==========================================================================
 * vec_ord_vector.S : vector loads and stores of one hart over shared bytes
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

#define LOCAL     (NK_SMEM_BASE + 0x9000)
#define REMOTE    (NK_SMEM_BASE + 6 * NK_SMEM_TILE_SIZE + 0x9000)
#define AREA      1024

/* Each case writes and reads its own part of the area, starting from the
   fill, with the accesses back to back. Loaded groups go to the result
   area, so a load that passed an older store, or a store that passed an
   older load, differs in the final memory comparison. */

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
        li      s5, 0x4100
        la      a5, indices

        /* data groups: v16 at e64, v20 at e8 */
        vsetvli t0, zero, e64, m4, tu, mu
        PATTERN v16, 0x0102030405060708, 0x1111
        vsetvli t0, zero, e8, m4, tu, mu
        PATTERN v20, 3, 0x80

        .irp    area, LOCAL, REMOTE, dram_area
        .ifc    \area, dram_area
        la      s0, dram_area
        .else
        li      s0, \area
        .endif
        FILL
        addi    s5, s5, 0x210

        /* ------------------------------------------------------------ unit-stride store, wider unit-stride load */
        addi    a1, s0, 4
        vsetivli zero, 16, e32, m1, tu, mu
        vse32.v v16, (a1)
        li      t1, 80
        vsetvli zero, t1, e8, m2, tu, mu
        vle8.v  v2, (s0)
        KEEP    v2, 2

        /* ------------------------------------------------------------ strided store, unit-stride load */
        addi    a1, s0, 128
        li      a2, 16
        vsetivli zero, 8, e64, m1, tu, mu
        vsse64.v v16, (a1), a2
        vsetivli zero, 16, e64, m2, tu, mu
        vle64.v v4, (a1)
        KEEP    v4, 2

        /* ------------------------------------------------------------ unit-stride store, reversed strided load */
        addi    a1, s0, 256
        vsetivli zero, 31, e16, m1, tu, mu
        vse16.v v20, (a1)
        addi    a1, s0, 318
        li      a2, -2
        li      t1, 32
        vsetvli zero, t1, e16, m1, tu, mu
        vlse16.v v6, (a1), a2
        KEEP    v6

        /* ------------------------------------------------------------ indexed store, unit-stride and indexed loads */
        addi    a1, s0, 320
        vsetivli zero, 16, e16, m1, tu, mu
        vle16.v v1, (a5)
        vsuxei16.v v20, (a1), v1
        vle16.v v7, (a1)
        KEEP    v7
        vsoxei16.v v16, (a1), v1
        vluxei16.v v9, (a1), v1
        KEEP    v9

        /* ------------------------------------------------------------ masked store, unmasked load */
        addi    a1, s0, 384
        li      t1, 0x9c
        vsetivli zero, 8, e8, m1, tu, mu
        vmv.v.x v0, t1
        li      t1, 64
        vsetvli zero, t1, e8, m1, tu, mu
        vse8.v  v20, (a1), v0.t
        vle8.v  v10, (a1)
        KEEP    v10

        /* ------------------------------------------------------------ three stores of different widths, one load */
        addi    a1, s0, 448
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v16, (a1)
        addi    a1, s0, 449
        li      a2, 3
        vsetivli zero, 20, e8, m1, tu, mu
        vsse8.v v20, (a1), a2
        addi    a1, s0, 460
        vsetivli zero, 8, e16, m1, tu, mu
        vse16.v v16, (a1), v0.t
        addi    a1, s0, 448
        li      t1, 64
        vsetvli zero, t1, e8, m1, tu, mu
        vle8.v  v11, (a1)
        KEEP    v11

        /* ------------------------------------------------------------ load, store, load over the same bytes */
        addi    a1, s0, 512
        vsetivli zero, 8, e64, m1, tu, mu
        vle64.v v12, (a1)
        vse64.v v17, (a1)
        vle64.v v13, (a1)
        KEEP    v12
        KEEP    v13
        addi    a1, s0, 516
        li      a2, 12
        vsetivli zero, 5, e32, m1, tu, mu
        vlse32.v v14, (a1), a2
        addi    a1, s0, 520
        li      a2, 8
        vsse32.v v16, (a1), a2
        KEEP    v14

        /* ------------------------------------------------------------ whole-register store and load */
        addi    a1, s0, 576
        vs2r.v  v20, (a1)
        addi    a1, s0, 600
        li      t1, 20
        vsetvli zero, t1, e32, m1, tu, mu
        vle32.v v15, (a1)
        KEEP    v15
        addi    a1, s0, 650
        vsetivli zero, 7, e8, m1, tu, mu
        vse8.v  v16, (a1)
        addi    a1, s0, 640
        vl1re64.v v24, (a1)
        KEEP    v24

        /* ------------------------------------------------------------ mask store, mask and byte loads */
        addi    a1, s0, 708
        li      t1, 200
        vsetvli zero, t1, e8, m8, tu, mu
        vsm.v   v20, (a1)
        addi    a1, s0, 704
        vlm.v   v25, (a1)
        vsetvli zero, t1, e8, m4, tu, mu
        vle8.v  v4, (a1)
        KEEP    v25
        KEEP    v4, 4

        /* ------------------------------------------------------------ fault-only-first load after a store */
        addi    a1, s0, 768
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v17, (a1)
        addi    a1, s0, 770
        vsetivli zero, 31, e16, m1, tu, mu
        vle16ff.v v27, (a1)
        csrr    t2, vl
        KEEP    v27
        NK_EXPECT t2, 31, 1

        /* ------------------------------------------------------------ four widths over one word range */
        addi    a1, s0, 832
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v18, (a1)
        addi    a1, s0, 835
        vsetivli zero, 5, e8, m1, tu, mu
        vse8.v  v20, (a1)
        addi    a1, s0, 842
        vsetivli zero, 3, e16, m1, tu, mu
        vse16.v v16, (a1)
        addi    a1, s0, 852
        vsetivli zero, 2, e32, m1, tu, mu
        vse32.v v17, (a1)
        addi    a1, s0, 832
        vsetivli zero, 8, e64, m1, tu, mu
        vle64.v v28, (a1)
        KEEP    v28

        /* ------------------------------------------------------------ long store, gathered load */
        addi    a1, s0, 896
        li      t1, 128
        vsetvli zero, t1, e8, m2, tu, mu
        vse8.v  v22, (a1)
        addi    a2, a5, 32
        vsetivli zero, 16, e8, m1, tu, mu
        vle8.v  v3, (a2)
        vluxei8.v v29, (a1), v3
        KEEP    v29
        vsetivli zero, 16, e64, m2, tu, mu
        vle64.v v30, (a1)
        KEEP    v30, 2
        .endr

        KEEP_CHECK
        li      a0, 0
        ret

        .data
        .balign 64
/* e16 byte offsets, a permutation of the even offsets 0 to 30, then e8
   byte offsets into a 128-byte span */
indices:
        .hword  14, 0, 30, 8, 2, 22, 16, 6, 28, 10, 4, 26, 20, 12, 24, 18
        .byte   127, 0, 64, 63, 65, 1, 126, 100, 5, 77, 31, 32, 90, 13, 50, 111
        .balign 64
dram_area:
        .zero   AREA

        KEEP_AREA 3 * 24 * 64
