/* ==========================================================================
 * vec_arith.S : vector integer arithmetic at every SEW
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Operands: v8 and v16 are patterns, v0 is a mask, v24 is the destination,
   refilled before each instruction so that undisturbed elements show. */
        .macro  FRESH
        vmv.v.x v24, s1
        .endm

        .macro  VV op
        FRESH
        \op     v24, v8, v16
        KEEP    v24
        FRESH
        \op     v24, v8, v16, v0.t
        KEEP    v24
        .endm

        .macro  VX op
        FRESH
        \op     v24, v8, s2
        KEEP    v24
        .endm

        .macro  VI op, imm
        FRESH
        \op     v24, v8, \imm
        KEEP    v24
        .endm

        .macro  CMP op
        vmv.v.x v28, s1
        \op     v28, v8, v16
        KEEP    v28
        .endm

        .macro  SUITE sew
        vsetvli s3, x0, \sew, m1, tu, mu
        PATTERN v8, 0x9e3779b97f4a7c15, 0x0123456789abcdef
        PATTERN v16, 0x2545f4914f6cdd1d, 0x7f4a7c159e3779b9
        vmsleu.vv v0, v8, v16
        li      s1, 0x5555555555555555
        li      s2, 0x0000000080000013

        VV      vadd.vv
        VX      vadd.vx
        VI      vadd.vi, -7
        VV      vsub.vv
        VX      vrsub.vx
        VI      vrsub.vi, 9
        VV      vand.vv
        VV      vor.vv
        VV      vxor.vv
        VI      vxor.vi, -1
        VV      vsll.vv
        VI      vsll.vi, 3
        VV      vsrl.vv
        VX      vsrl.vx
        VV      vsra.vv
        VI      vsra.vi, 5
        VV      vminu.vv
        VV      vmin.vv
        VV      vmaxu.vv
        VX      vmax.vx
        VV      vmul.vv
        VX      vmul.vx
        VV      vdivu.vv
        VV      vdiv.vv
        VV      vremu.vv
        VX      vrem.vx
        VV      vmacc.vv
        VV      vnmsac.vv
        VV      vmadd.vv
        VV      vnmsub.vv
        CMP     vmseq.vv
        CMP     vmsne.vv
        CMP     vmsltu.vv
        CMP     vmslt.vv
        CMP     vmsleu.vv
        CMP     vmsle.vv
        vmv.v.x v28, s1
        vmsgtu.vx v28, v8, s2
        KEEP    v28
        vmv.v.x v28, s1
        vmsgt.vi v28, v8, -3
        KEEP    v28

        /* merge, carry and moves */
        vmerge.vvm v24, v8, v16, v0
        KEEP    v24
        vmerge.vim v24, v8, 11, v0
        KEEP    v24
        vadc.vvm v24, v8, v16, v0
        KEEP    v24
        vmadc.vvm v28, v8, v16, v0
        KEEP    v28
        vsbc.vvm v24, v8, v16, v0
        KEEP    v24
        vmsbc.vv v28, v8, v16
        KEEP    v28
        vmv.v.i v24, -12
        KEEP    v24
        vmv.s.x v24, s2
        KEEP    v24
        vmv.x.s a2, v8
        vid.v   v24, v0.t
        KEEP    v24
        viota.m v24, v0
        KEEP    v24

        /* reductions */
        vmv.v.x v28, s1
        vredsum.vs v28, v8, v16
        KEEP    v28
        vredmaxu.vs v28, v8, v16, v0.t
        KEEP    v28
        vredmin.vs v28, v8, v16
        KEEP    v28
        vredand.vs v28, v8, v16
        vredor.vs v29, v8, v16
        vredxor.vs v30, v8, v16
        KEEP    v28, 4

        /* slides */
        FRESH
        vslideup.vi v24, v8, 3
        KEEP    v24
        FRESH
        vslidedown.vx v24, v8, s3
        KEEP    v24
        FRESH
        li      t0, 5
        vslidedown.vx v24, v8, t0, v0.t
        KEEP    v24
        FRESH
        vslide1up.vx v24, v8, s2
        KEEP    v24
        FRESH
        vslide1down.vx v24, v8, s2
        KEEP    v24

        /* mask instructions */
        vcpop.m a3, v0
        vfirst.m a4, v0
        vmand.mm v28, v0, v8
        vmnor.mm v29, v0, v8
        vmxnor.mm v30, v0, v16
        vmandn.mm v31, v16, v0
        KEEP    v28, 4
        vmsbf.m v28, v0
        vmsif.m v29, v0
        vmsof.m v30, v0
        KEEP    v28, 4
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT
        SUITE   e8
        SUITE   e16
        SUITE   e32
        SUITE   e64

        /* ------------------------------------------------------------ widening and extension */
        vsetvli s3, x0, e16, m1, tu, mu
        PATTERN v8, 0x4f6d, 0x8123
        PATTERN v9, 0x7d1d, 0x1777
        vwadd.vv v16, v8, v9
        KEEP    v16, 2
        vwaddu.vx v16, v8, s2
        KEEP    v16, 2
        vwsub.wv v16, v16, v9
        KEEP    v16, 2
        vwmul.vv v16, v8, v9
        KEEP    v16, 2
        vwmulsu.vv v16, v8, v9
        KEEP    v16, 2
        vwmacc.vv v16, v8, v9
        KEEP    v16, 2
        vwmaccu.vx v16, s2, v9
        KEEP    v16, 2
        vwmaccus.vx v16, s2, v9
        KEEP    v16, 2
        vwredsum.vs v20, v8, v16
        KEEP    v20
        vsetvli s3, x0, e64, m1, tu, mu
        vsext.vf4 v24, v8
        KEEP    v24
        vzext.vf8 v24, v8
        KEEP    v24
        vsetvli s3, x0, e32, m1, tu, mu
        vnsra.wi v24, v16, 7
        KEEP    v24
        vnsrl.wx v24, v16, s2
        KEEP    v24

        /* ------------------------------------------------------------ short vl and LMUL 4 */
        li      t0, 29
        vsetvli s3, t0, e32, m4, tu, mu
        PATTERN v8, 0x01000193, 0x811c9dc5
        vmv.v.i v16, 3
        vmul.vv v16, v8, v8
        KEEP    v16, 4
        KEEP_CHECK

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 32768
