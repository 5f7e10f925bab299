/* ==========================================================================
 * vec_sub_policy_forms.S : forms under tail- and mask-agnostic policies
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* The forms that ran only under tu, mu run masked, with a tail, under ta,
   ma, and again at SEW 32 and 64 under one agnostic policy. The
   specification leaves agnostic elements undisturbed, so every result
   keeps the old destination there. */

        .macro  SETUP sew, lmul, tail, mask, vl, rm
        li      t0, \vl
        vsetvli s4, t0, e\sew, m\lmul, \tail, \mask
        li      t1, \rm
        csrw    vxrm, t1
        csrw    vxsat, zero
        .endm

        .macro  SCALAR reg
        sd      \reg, 0(s11)
        addi    s11, s11, 64
        .endm

/* one single-width result, vd v8 */
        .macro  ONE lmul, text:vararg
        \text
        KEEP    v8, \lmul
        .endm

        .macro  SINGLE sew, lmul
        ONE     \lmul, vaadd.vv v8, v16, v24, v0.t
        ONE     \lmul, vaadd.vx v8, v16, s6, v0.t
        ONE     \lmul, vaaddu.vx v8, v24, s6, v0.t
        ONE     \lmul, vadd.vx v8, v16, s6, v0.t
        ONE     \lmul, vand.vx v8, v24, s6, v0.t
        ONE     \lmul, vasub.vx v8, v16, s7, v0.t
        ONE     \lmul, vdivu.vx v8, v16, s7, v0.t
        START   3
        ONE     \lmul, vmacc.vv v8, v16, v24, v0.t
        ONE     \lmul, vmadd.vv v8, v24, v16, v0.t
        ONE     \lmul, vmax.vv v8, v16, v24, v0.t
        ONE     \lmul, vmax.vx v8, v24, s6, v0.t
        ONE     \lmul, vmaxu.vv v8, v24, v16, v0.t
        ONE     \lmul, vmin.vv v8, v16, v24, v0.t
        ONE     \lmul, vmin.vx v8, v16, s7, v0.t
        ONE     \lmul, vminu.vv v8, v24, v16, v0.t
        ONE     \lmul, vmul.vx v8, v16, s6, v0.t
        .if     \sew < 64
        ONE     \lmul, vmulhsu.vv v8, v16, v24, v0.t
        ONE     \lmul, vmulhu.vv v8, v24, v16, v0.t
        ONE     \lmul, vsmul.vv v8, v16, v24, v0.t
        START   1
        ONE     \lmul, vsmul.vx v8, v24, s7, v0.t
        .endif
        ONE     \lmul, vnmsac.vx v8, s6, v16, v0.t
        ONE     \lmul, vnmsub.vv v8, v24, v16, v0.t
        ONE     \lmul, vor.vv v8, v16, v24, v0.t
        ONE     \lmul, vrem.vv v8, v16, v24, v0.t
        ONE     \lmul, vremu.vv v8, v24, v16, v0.t
        ONE     \lmul, vremu.vx v8, v16, s7, v0.t
        ONE     \lmul, vrsub.vi v8, v16, -7, v0.t
        ONE     \lmul, vrsub.vx v8, v24, s6, v0.t
        START   2
        ONE     \lmul, vsaddu.vi v8, v16, 13, v0.t
        ONE     \lmul, vsaddu.vx v8, v24, s6, v0.t
        ONE     \lmul, vsll.vi v8, v16, 5, v0.t
        ONE     \lmul, vsll.vv v8, v24, v16, v0.t
        ONE     \lmul, vsra.vi v8, v24, 3, v0.t
        ONE     \lmul, vsrl.vv v8, v16, v24, v0.t
        ONE     \lmul, vsrl.vx v8, v24, s7, v0.t
        ONE     \lmul, vssra.vv v8, v16, v24, v0.t
        ONE     \lmul, vssra.vx v8, v24, s7, v0.t
        ONE     \lmul, vssub.vv v8, v16, v24, v0.t
        ONE     \lmul, vssubu.vx v8, v24, s6, v0.t
        ONE     \lmul, vsub.vx v8, v16, s6, v0.t
        ONE     \lmul, vxor.vi v8, v24, -3, v0.t
        ONE     \lmul, vxor.vv v8, v16, v24, v0.t
        ONE     \lmul, vadc.vim v8, v16, 9, v0
        ONE     \lmul, vmerge.vxm v8, v24, s6, v0
        csrr    t2, vxsat
        SCALAR  t2
        .endm

/* mask results, vd v1 */
        .macro  MASKS
        vmadc.vvm v1, v16, v24, v0
        KEEP    v1
        vmsbc.vxm v1, v24, s6, v0
        KEEP    v1
        vmseq.vv v1, v16, v16, v0.t
        KEEP    v1
        vmsgt.vi v1, v16, -2, v0.t
        KEEP    v1
        vmsgt.vx v1, v24, s7, v0.t
        KEEP    v1
        START   5
        vmsgtu.vx v1, v16, s6, v0.t
        KEEP    v1
        vmsle.vv v1, v16, v24, v0.t
        KEEP    v1
        vmsleu.vi v1, v24, 7, v0.t
        KEEP    v1
        vmsleu.vv v1, v24, v16, v0.t
        KEEP    v1
        vmslt.vx v1, v16, s7, v0.t
        KEEP    v1
        vmsltu.vv v1, v16, v24, v0.t
        KEEP    v1
        vmsltu.vx v1, v24, s6, v0.t
        KEEP    v1
        vmsne.vv v1, v24, v16, v0.t
        KEEP    v1
        vmand.mm v1, v2, v3
        KEEP    v1
        vmandn.mm v1, v3, v2
        KEEP    v1
        vmor.mm v1, v2, v0
        KEEP    v1
        START   7
        vmorn.mm v1, v0, v3
        KEEP    v1
        vmxnor.mm v1, v2, v3
        KEEP    v1
        vfirst.m t3, v2, v0.t
        SCALAR  t3
        vmv.s.x v1, s6
        KEEP    v1
        vredmax.vs v4, v16, v24, v0.t
        KEEP    v4
        vredminu.vs v4, v24, v16, v0.t
        KEEP    v4
        .endm

/* widening results, vd v8 of twice LMUL */
        .macro  WONE lmul, text:vararg
        \text
        KEEP    v8, 2 * \lmul
        .endm

        .macro  WIDE lmul
        WONE    \lmul, vwadd.vv v8, v16, v24, v0.t
        WONE    \lmul, vwadd.vx v8, v24, s6, v0.t
        WONE    \lmul, vwadd.wx v8, v16, s7, v0.t
        WONE    \lmul, vwaddu.vv v8, v24, v16, v0.t
        WONE    \lmul, vwaddu.vx v8, v16, s6, v0.t
        START   4
        WONE    \lmul, vwmacc.vv v8, v16, v24, v0.t
        WONE    \lmul, vwmaccsu.vx v8, s7, v24, v0.t
        WONE    \lmul, vwmaccu.vx v8, s6, v16, v0.t
        WONE    \lmul, vwmaccus.vx v8, s6, v24, v0.t
        WONE    \lmul, vwmul.vv v8, v16, v24, v0.t
        WONE    \lmul, vwmulsu.vv v8, v24, v16, v0.t
        WONE    \lmul, vwmulsu.vx v8, v16, s7, v0.t
        WONE    \lmul, vwsub.vx v8, v24, s6, v0.t
        START   1
        WONE    \lmul, vwsub.wv v8, v16, v24, v0.t
        WONE    \lmul, vwsub.wx v8, v24, s6, v0.t
        WONE    \lmul, vwsubu.vv v8, v16, v24, v0.t
        WONE    \lmul, vwsubu.wv v8, v24, v16, v0.t
        vwredsum.vs v4, v16, v24, v0.t
        KEEP    v4
        vwredsumu.vs v4, v24, v16, v0.t
        KEEP    v4
        .endm

/* narrowing results, vd v8 of LMUL */
        .macro  NARROW lmul
        ONE     \lmul, vnclip.wi v8, v16, 3, v0.t
        ONE     \lmul, vnclip.wv v8, v24, v16, v0.t
        ONE     \lmul, vnclip.wx v8, v16, s7, v0.t
        START   2
        ONE     \lmul, vnclipu.wi v8, v24, 11, v0.t
        ONE     \lmul, vnclipu.wv v8, v16, v24, v0.t
        ONE     \lmul, vnclipu.wx v8, v24, s6, v0.t
        ONE     \lmul, vnsra.wv v8, v16, v24, v0.t
        ONE     \lmul, vnsra.wx v8, v24, s7, v0.t
        START   3
        ONE     \lmul, vnsrl.wi v8, v16, 1, v0.t
        ONE     \lmul, vnsrl.wv v8, v24, v16, v0.t
        ONE     \lmul, vnsrl.wx v8, v16, s6, v0.t
        csrr    t2, vxsat
        SCALAR  t2
        .endm

        .macro  ARITH sew, lmul, tail, mask, vl, rm
        SETUP   \sew, \lmul, \tail, \mask, \vl, \rm
        SINGLE  \sew, \lmul
        MASKS
        .if     \sew < 64 && \lmul < 8
        WIDE    \lmul
        NARROW  \lmul
        .endif
        .endm

/* indexed accesses of EEW eew at SEW 16, LMUL 2 with index i * 8 in v24 */
        .macro  INDEXED eew, emul, tail, mask
        vsetvli t0, zero, e\eew, m\emul, tu, mu
        vid.v   v24
        vsll.vi v24, v24, 3
        li      t0, 29
        vsetvli t0, t0, e16, m2, \tail, \mask
        vluxei\eew\().v v8, (s5), v24, v0.t
        KEEP    v8, 2
        vloxei\eew\().v v8, (s5), v24, v0.t
        KEEP    v8, 2
        vsuxei\eew\().v v16, (s11), v24, v0.t
        addi    s11, s11, 256
        vsoxei\eew\().v v8, (s11), v24, v0.t
        addi    s11, s11, 256
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        RANDOM_VREGS
        la      s5, source
        vs8r.v  v24, (s5)
        RANDOM_MASK
        vsetvli t0, zero, e8, m1, tu, mu
        li      t1, 0x5c
        vmsltu.vx v2, v16, t1
        vmsltu.vx v3, v24, t1
        KEEP_INIT
        li      s6, 0x8e41b6d27f03c95a
        li      s7, 0xfffffffffffffff5

        /* ------------------------------------------------------------ arithmetic */
        ARITH   8, 1, ta, ma, 45, 0
        ARITH   32, 1, ta, mu, 11, 2
        ARITH   64, 1, tu, ma, 5, 3

        /* ------------------------------------------------------------ extension at SEW 64 */
        li      t0, 13
        vsetvli t0, t0, e64, m8, ta, ma
        vzext.vf8 v8, v31, v0.t
        KEEP    v8, 8

        /* ------------------------------------------------------------ mask and indexed accesses */
        li      t0, 200
        vsetvli t0, t0, e8, m4, ta, ma
        vlm.v   v1, (s5)
        KEEP    v1
        vsm.v   v3, (s11)
        addi    s11, s11, 64
        INDEXED 16, 2, ta, ma
        INDEXED 32, 4, ta, ma
        INDEXED 64, 8, ta, ma

        KEEP_CHECK
        li      a0, 0
        ret

        .data
        .balign 512
source:
        .zero   512

        KEEP_AREA 339 * 64
