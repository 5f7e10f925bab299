/* ==========================================================================
 * vec_order_span.S : vector accesses over the local and remote paths
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Tile 0 ends where tile 1 begins, so an access around EDGE takes the local
   port below it and the remote port above it. */
#define EDGE      (NK_SMEM_BASE + NK_SMEM_TILE_SIZE)
#define LOCAL     (NK_SMEM_BASE + 0x4000)

/* Keeps the first code whose two groups differ in s10, so that every case
   runs and the final memory comparison sees all of them. */
        .macro  SAME code, left, right
        vmsne.vv v1, \left, \right
        vcpop.m t0, v1
        beqz    t0, 98763f
        bnez    s10, 98763f
        li      s10, \code
98763:
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        li      s10, 0
        KEEP_INIT
        li      s0, EDGE - 128
        li      s1, EDGE
        la      s2, dram_area
        li      s3, LOCAL

        /* ------------------------------------------------------------ known contents around the edge */
        /* Every block that a load reads is written first, because nk_vlsu
           reads whole blocks and the banks start from unknown values. */
        li      t1, EDGE - 256
        vs8r.v  v24, (t1)
        vs2r.v  v24, (s3)

        /* ------------------------------------------------------------ unit-stride store over the edge */
        vsetvli t0, zero, e64, m4, tu, mu
        PATTERN v4, 0x0101010101010101, 0x1000
        vse64.v v4, (s0)
        vl2re64.v v8, (s0)
        vl2re64.v v10, (s1)
        SAME    1, v4, v8
        KEEP    v8, 4

        /* ------------------------------------------------------------ load, then store over the same bytes */
        PATTERN v12, 3, 0x2000
        vle64.v v16, (s0)
        vse64.v v12, (s0)
        vle64.v v20, (s0)
        SAME    2, v4, v16
        SAME    3, v12, v20
        KEEP    v16, 4
        KEEP    v20, 4

        /* ------------------------------------------------------------ misaligned, at e8 */
        vsetvli t0, zero, e8, m4, tu, mu
        PATTERN v4, 7, 0x31
        addi    t1, s0, 37
        vse8.v  v4, (t1)
        vle8.v  v8, (t1)
        vse8.v  v8, (t1)
        vle8.v  v12, (t1)
        SAME    4, v4, v8
        SAME    5, v4, v12
        KEEP    v12, 4

        /* ------------------------------------------------------------ strided over the edge */
        vsetivli zero, 8, e64, m1, tu, mu
        PATTERN v4, 0x11, 0x3000
        addi    t1, s1, -64
        li      t2, 24
        vsse64.v v4, (t1), t2
        vsetivli zero, 3, e64, m1, tu, mu
        vlse64.v v8, (t1), t2
        addi    t3, s1, 8
        vsetivli zero, 5, e64, m1, tu, mu
        vlse64.v v9, (t3), t2
        vsetivli zero, 3, e64, m1, tu, mu
        SAME    6, v4, v8
        vsetivli zero, 8, e64, m1, tu, mu
        vslidedown.vi v5, v4, 3
        vsetivli zero, 5, e64, m1, tu, mu
        SAME    7, v5, v9
        vsetivli zero, 8, e64, m1, tu, mu
        vmv.v.i v10, 0
        vlse64.v v10, (t1), t2
        vsse64.v v5, (t1), t2
        vlse64.v v11, (t1), t2
        SAME    8, v4, v10
        SAME    9, v5, v11
        KEEP    v8
        KEEP    v9
        KEEP    v11

        /* ------------------------------------------------------------ negative stride from the remote side */
        vsetivli zero, 16, e32, m1, tu, mu
        PATTERN v4, 0x101, 0x4000
        addi    t1, s1, 60
        li      t2, -12
        vsse32.v v4, (t1), t2
        vle32.v v8, (s0)
        vle32.v v9, (s1)
        vlse32.v v10, (t1), t2
        SAME    10, v4, v10
        KEEP    v8
        KEEP    v9

        /* ------------------------------------------------------------ indexed over the edge */
        vsetivli zero, 8, e64, m1, tu, mu
        la      t1, index_edge
        vle64.v v6, (t1)
        PATTERN v4, 0x21, 0x5000
        vsuxei64.v v4, (s0), v6
        vl2re64.v v8, (s0)
        vl2re64.v v10, (s1)
        vluxei64.v v12, (s0), v6
        SAME    11, v4, v12
        KEEP    v8, 2
        KEEP    v10, 2
        PATTERN v5, 0x43, 0x6000
        vluxei64.v v13, (s0), v6
        vsoxei64.v v5, (s0), v6
        vloxei64.v v14, (s0), v6
        SAME    12, v4, v13
        SAME    13, v5, v14

        /* ------------------------------------------------------------ unit-stride in DRAM */
        vsetvli t0, zero, e64, m4, tu, mu
        PATTERN v4, 0x0202020202020202, 0x7000
        addi    t1, s2, 24
        vse64.v v4, (t1)
        vl2re64.v v8, (t1)
        addi    t3, t1, 128
        vl2re64.v v10, (t3)
        SAME    14, v4, v8
        PATTERN v12, 5, 0x8000
        vle64.v v16, (t1)
        vse64.v v12, (t1)
        vle64.v v20, (t1)
        SAME    15, v4, v16
        SAME    16, v12, v20
        KEEP    v20, 4

        /* ------------------------------------------------------------ strided between tile memory and DRAM */
        vsetivli zero, 2, e64, m1, tu, mu
        PATTERN v4, 0x100, 0x9000
        sub     t2, s2, s3
        vsse64.v v4, (s3), t2
        vle64.v v8, (s3)
        vle64.v v9, (s2)
        vlse64.v v10, (s3), t2
        SAME    17, v4, v10
        neg     t2, t2
        PATTERN v5, 0x200, 0xa000
        vlse64.v v11, (s2), t2
        vsse64.v v5, (s2), t2
        vlse64.v v12, (s2), t2
        SAME    18, v5, v12
        vsetivli zero, 1, e64, m1, tu, mu
        SAME    19, v8, v4
        KEEP    v9
        KEEP    v11
        vsetivli zero, 2, e64, m1, tu, mu

        /* ------------------------------------------------------------ indexed between tile memory and DRAM */
        vsetivli zero, 8, e64, m1, tu, mu
        sub     t2, s2, s3
        vid.v   v6
        vsll.vi v6, v6, 3
        vand.vi v7, v6, 8
        vmseq.vi v0, v7, 8
        vadd.vx v6, v6, t2, v0.t
        vadd.vi v6, v6, 8, v0.t
        PATTERN v4, 0x301, 0xb000
        vsuxei64.v v4, (s3), v6
        vle64.v v8, (s3)
        addi    t3, s2, 16
        vle64.v v9, (t3)
        vluxei64.v v10, (s3), v6
        SAME    20, v4, v10
        KEEP    v8
        KEEP    v9
        PATTERN v5, 0x503, 0xc000
        vluxei64.v v11, (s3), v6
        vsoxei64.v v5, (s3), v6
        vloxei64.v v12, (s3), v6
        SAME    21, v4, v11
        SAME    22, v5, v12
        KEEP    v12

        KEEP_CHECK
        mv      ra, s9
        mv      a0, s10
        ret

        .data
        .balign 64
/* element offsets from EDGE - 128, out of order across the edge */
index_edge:
        .dword  0, 136, 8, 200, 120, 144, 16, 248

        .balign 64
dram_area:
        .zero   512

        KEEP_AREA 2560
