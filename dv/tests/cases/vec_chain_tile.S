/* ==========================================================================
 * vec_chain_tile.S : chained vector kernels behind remote tile memory loads
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

#define REMOTE (NK_SMEM_BASE + 15 * NK_SMEM_TILE_SIZE + 0x2000)
#define LOCAL  (NK_SMEM_BASE + 0x2000)

/* The kernels of vec_chain_dram run on samples in tile 15, the farthest
   from tile 0, so every consumer chains behind remote responses that
   arrive late and out of order, and store to local memory. The consumers
   read elements far from the group they write: widening and narrowing
   pairs, slides by immediates and by registers, reductions, indexed
   loads and a read at another EEW. */

        .macro  KERNELS
        /* widening, then narrowing of the widened group */
        li      t0, 128
        vsetvli zero, t0, e16, m4, tu, mu
        vle16.v v8, (s0)
        vwadd.vx v16, v8, s2
        vnsra.wi v4, v16, 3
        vwmul.vv v24, v4, v8
        SHOW    v4, 4
        SHOW    v24, 8

        /* slides by immediate and by register, compare and merge */
        li      t0, 60
        vsetvli zero, t0, e32, m2, tu, mu
        vmv.v.x v12, s3
        vle32.v v8, (s0)
        vslideup.vi v12, v8, 5
        vslidedown.vx v14, v8, s4
        vslide1down.vx v16, v8, s2
        vmslt.vv v0, v14, v16
        vmerge.vvm v18, v12, v16, v0
        SHOW    v12, 2
        SHOW    v14, 2
        SHOW    v18, 2

        /* strided load into a reduction and a scalar result */
        li      t0, 21
        vsetvli zero, t0, e64, m4, tu, mu
        li      t1, 24
        vlse64.v v8, (s0), t1
        vmv.s.x v2, zero
        vredmax.vs v2, v8, v2
        vmv.x.s a3, v2
        vredxor.vs v3, v8, v8
        vmv.x.s a4, v3

        /* indexed load feeding an add and a widening reduction */
        li      t0, 32
        vsetvli zero, t0, e32, m2, tu, mu
        vid.v   v20
        li      t1, 44
        vmul.vx v20, v20, t1
        vluxei32.v v22, (s0), v20
        vadd.vv v24, v22, v20
        vmv.s.x v2, zero
        vwredsumu.vs v2, v24, v2
        SHOW    v24, 2
        SHOW    v2

        /* 512 bytes, a slide far down, a compare and its count */
        li      t0, 512
        vsetvli zero, t0, e8, m8, tu, mu
        vle8.v  v8, (s0)
        vslidedown.vx v16, v8, s5
        vmsltu.vv v1, v16, v8
        vcpop.m a5, v1
        vfirst.m a6, v1
        SHOW    v16, 8

        /* two loads in flight into one multiply and a sum */
        vsetivli zero, 8, e64, m1, tu, mu
        vle64.v v4, (s0)
        addi    t1, s0, 448
        vle64.v v5, (t1)
        vmul.vv v6, v4, v5
        vredsum.vs v7, v6, v4
        vmv.x.s a7, v7

        /* loaded at EEW 16 and read at EEW 32 */
        li      t0, 64
        vsetvli zero, t0, e16, m2, tu, mu
        vle16.v v10, (s0)
        li      t0, 32
        vsetvli zero, t0, e32, m2, tu, mu
        vadd.vv v12, v10, v10
        SHOW    v12, 2

        /* masked taps of a widening multiply-accumulate */
        li      t0, 64
        vsetvli zero, t0, e32, m4, tu, mu
        vmv.v.i v24, 0
        vsetvli zero, t0, e16, m2, tu, mu
        la      t1, mask_bits
        vlm.v   v0, (t1)
        li      t2, 0
        li      t3, 6
1:      slli    t1, t2, 1
        add     t1, t1, s0
        vle16.v v8, (t1)
        addi    t4, t2, -3
        vwmacc.vx v24, t4, v8, v0.t
        addi    t2, t2, 1
        bne     t2, t3, 1b
        SHOW    v24, 4

        /* results stored chained behind the last accumulate */
        vsetvli zero, t0, e32, m4, tu, mu
        vse32.v v24, (s1)
        vmv.x.s a3, v24
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ samples in tile 15 */
        li      s0, REMOTE
        li      t0, 0x7fe10033800b1fd5
        li      t1, 0x5851f42d4c957f2d
        li      t2, 0x14057b7ef767814f
        li      t3, 256
        mv      t4, s0
1:      sd      t0, 0(t4)
        mul     t0, t0, t1
        add     t0, t0, t2
        addi    t4, t4, 8
        addi    t3, t3, -1
        bnez    t3, 1b
        fence

        li      s1, LOCAL
        li      s2, 0xfffffffffffff3b1
        li      s3, 0x5a5a5a5a5a5a5a5a
        li      s4, 3
        li      s5, 100
        KERNELS

        li      a0, LOCAL
        li      a1, 256
        call    show_bytes
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT

        .data
        .balign 64
mask_bits:
        .dword  0xf0f0f0f0f731efbd
