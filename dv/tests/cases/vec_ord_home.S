/* ==========================================================================
 * vec_ord_home.S : vector accesses across the boundary of two homes
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

        NK_CONFIG NK_CR_FETCH_EN, 0x3

#define TILE(t)   (NK_SMEM_BASE + (t) * NK_SMEM_TILE_SIZE)
#define DONE      (TILE(0) + 0xb000)
#define GO        0x600d
#define SLOTS     48

/* Hart 1 works at the end of tile 0, where its accesses take the remote
   port below the boundary and the local port above it, and at the end of
   tile 4, two remote homes. Hart 0 works at the end of tile 7, two remote
   homes of another row. Each access is followed at once by one that must
   see it, on either side of the boundary. s0 is the boundary. */

        .macro  EDGE_CASES
        /* known contents, 128 bytes either side */
        addi    a1, s0, -128
        vsetvli t0, zero, e8, m4, tu, mu
        vid.v   v8
        vadd.vx v8, v8, s5
        vse8.v  v8, (a1)
        addi    s5, s5, 37

        /* unit-stride store over the boundary, scalar loads either side */
        addi    a1, s0, -32
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v1
        vadd.vx v1, v1, s5
        vse64.v v1, (a1)
        ld      t0, -8(s0)
        add     s4, s4, t0
        vse64.v v1, (a1)
        ld      t0, 0(s0)
        add     s4, s4, t0
        vadd.vi v1, v1, 1
        vse64.v v1, (a1)
        lw      t0, -4(s0)
        add     s4, s4, t0

        /* scalar stores either side, unit-stride load over the boundary */
        li      t1, 0x5a5a5a5a5a5a5a5a
        sd      t1, -16(s0)
        sd      t1, 8(s0)
        vle64.v v2, (a1)
        KEEP    v2

        /* load over the boundary, then byte stores either side */
        addi    a1, s0, -29
        li      t1, 64
        vsetvli zero, t1, e8, m1, tu, mu
        vle8.v  v3, (a1)
        sb      zero, -1(s0)
        sb      zero, 0(s0)
        KEEP    v3

        /* misaligned store, then a load of other misalignment */
        vmv.v.x v4, s5
        vse8.v  v4, (a1)
        addi    a1, s0, -30
        li      t1, 32
        vsetvli zero, t1, e16, m1, tu, mu
        vle16.v v5, (a1)
        KEEP    v5

        /* negative stride from above the boundary, then back */
        addi    a1, s0, 20
        li      a2, -12
        vsetivli zero, 6, e32, m1, tu, mu
        vid.v   v6
        vadd.vx v6, v6, s5
        vsse32.v v6, (a1), a2
        vlse32.v v7, (a1), a2
        addi    a3, s0, -64
        vsetivli zero, 16, e64, m2, tu, mu
        vle64.v v10, (a3)
        KEEP    v10, 2

        /* indexed store alternating sides, scalar and indexed loads */
        vsetivli zero, 8, e64, m1, tu, mu
        la      a3, edge_offsets
        vle64.v v12, (a3)
        addi    a1, s0, -64
        vid.v   v13
        vsll.vi v13, v13, 4
        vadd.vx v13, v13, s5
        vsuxei64.v v13, (a1), v12
        ld      t0, 72(a1)
        add     s4, s4, t0
        vsoxei64.v v1, (a1), v12
        ld      t0, 56(a1)
        add     s4, s4, t0
        vluxei64.v v14, (a1), v12
        KEEP    v14

        /* masked half words over the boundary */
        li      t1, 0x6c
        vsetivli zero, 4, e8, m1, tu, mu
        vmv.v.x v0, t1
        addi    a1, s0, -16
        vsetivli zero, 16, e16, m1, tu, mu
        vmv.v.x v15, s5
        vse16.v v15, (a1), v0.t
        lh      t0, -12(s0)
        add     s4, s4, t0
        lh      t0, 4(s0)
        add     s4, s4, t0

        /* AMOs either side after a store over the boundary */
        addi    a1, s0, -32
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v1, (a1)
        addi    a2, s0, -8
        li      t1, 3
        amoadd.d t0, t1, (a2)
        add     s4, s4, t0
        vse64.v v1, (a1)
        amoadd.d t0, t1, (s0)
        add     s4, s4, t0

        /* LR either side, store over the boundary, SC */
        lr.d    t0, (s0)
        vse64.v v2, (a1)
        sc.d    t2, t1, (s0)
        add     s4, s4, t2
        addi    a2, s0, -8
        lr.d    t0, (a2)
        li      t1, 0xf7
        vsetivli zero, 1, e8, m1, tu, mu
        vmv.s.x v0, t1
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v2, (a1), v0.t
        sc.d    t2, t1, (a2)
        add     s4, s4, t2
        addi    a1, s0, -64
        vsetivli zero, 16, e64, m2, tu, mu
        vle64.v v10, (a1)
        KEEP    v10, 2
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        li      s4, 0
        la      s11, vec_results
        bnez    a0, 1f

        /* ------------------------------------------------------------ hart 0 */
        li      t0, DONE
        sd      zero, 0(t0)
        li      s5, 0x21
        li      s0, TILE(8)
        EDGE_CASES
        li      t1, DONE
        li      t2, GO
2:      ld      t0, 0(t1)
        bne     t0, t2, 2b
        j       3f

        /* ------------------------------------------------------------ hart 1 */
1:      addi    s11, s11, SLOTS * 64 / 2
        li      s5, 0x43
        li      s0, TILE(1)
        EDGE_CASES
        li      s0, TILE(5)
        EDGE_CASES
        fence
        li      t1, DONE
        li      t0, GO
        sd      t0, 0(t1)

3:      mv      ra, s9
        li      a0, 0
        ret

        .data
        .balign 64
/* byte offsets from the boundary less 64, alternating sides */
edge_offsets:
        .dword  56, 64, 48, 80, 8, 120, 72, 40

        KEEP_AREA SLOTS * 64
