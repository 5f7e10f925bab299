/* ==========================================================================
 * vec_lmul_wide.S : widening, narrowing, extension and fixed point at every SEW and LMUL
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Operand groups: v8 (vs2) and v16 (vs1) hold random words with zero, all
   ones and minimum values mixed in, v0 is a random mask and v24 the
   destination. vl is three below VLMAX, so every result shows its tail. */

/* destination refilled at EEW 64 before each instruction */
        .macro  FRESH sew, lmul
        vsetvli t0, x0, e64, m8, tu, mu
        vmv.v.x v24, s1
        vsetvli zero, s4, e\sew, m\lmul, tu, mu
        .endm

        .macro  OP sew, lmul, regs, text:vararg
        FRESH   \sew, \lmul
        \text
        KEEP    v24, \regs
        .endm

/* fixed point: vxsat cleared before and read after */
        .macro  FIXED sew, lmul, mode, text:vararg
        FRESH   \sew, \lmul
        csrwi   vxrm, \mode
        csrwi   vxsat, 0
        \text
        csrr    a5, vxsat
        KEEP    v24, \lmul
        .endm

        .macro  SUITE sew, lmul
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        addi    s4, t0, -3
        vsetvli zero, s4, e\sew, m\lmul, tu, mu

        /* widening, destination at 2 x SEW */
        .if \sew < 64 && \lmul < 8
        OP      \sew, \lmul, 2*\lmul, vwaddu.vv v24, v8, v16, v0.t
        OP      \sew, \lmul, 2*\lmul, vwadd.vx v24, v8, s2
        OP      \sew, \lmul, 2*\lmul, vwsubu.vv v24, v16, v8
        OP      \sew, \lmul, 2*\lmul, vwsub.vx v24, v8, s3, v0.t
        OP      \sew, \lmul, 2*\lmul, vwaddu.wv v24, v8, v16
        OP      \sew, \lmul, 2*\lmul, vwadd.wx v24, v8, s2, v0.t
        OP      \sew, \lmul, 2*\lmul, vwsubu.wx v24, v8, s3
        OP      \sew, \lmul, 2*\lmul, vwsub.wv v24, v8, v16, v0.t
        OP      \sew, \lmul, 2*\lmul, vwmul.vv v24, v8, v16, v0.t
        OP      \sew, \lmul, 2*\lmul, vwmulu.vx v24, v16, s2
        OP      \sew, \lmul, 2*\lmul, vwmulsu.vv v24, v8, v16
        OP      \sew, \lmul, 2*\lmul, vwmacc.vv v24, v8, v16, v0.t
        OP      \sew, \lmul, 2*\lmul, vwmaccu.vx v24, s2, v16
        OP      \sew, \lmul, 2*\lmul, vwmaccsu.vv v24, v16, v8
        OP      \sew, \lmul, 2*\lmul, vwmaccus.vx v24, s3, v8, v0.t

        /* narrowing, source at 2 x SEW */
        OP      \sew, \lmul, \lmul, vnsrl.wv v24, v8, v16
        OP      \sew, \lmul, \lmul, vnsrl.wi v24, v8, 3, v0.t
        OP      \sew, \lmul, \lmul, vnsra.wx v24, v8, s2
        FIXED   \sew, \lmul, 0, vnclipu.wv v24, v8, v16
        FIXED   \sew, \lmul, 1, vnclipu.wi v24, v8, 1, v0.t
        FIXED   \sew, \lmul, 2, vnclip.wi v24, v8, 5, v0.t
        FIXED   \sew, \lmul, 3, vnclip.wx v24, v8, s3
        .endif

        /* integer extension */
        .if \sew >= 16
        OP      \sew, \lmul, \lmul, vzext.vf2 v24, v8
        OP      \sew, \lmul, \lmul, vsext.vf2 v24, v16, v0.t
        .endif
        .if \sew >= 32
        OP      \sew, \lmul, \lmul, vzext.vf4 v24, v16, v0.t
        OP      \sew, \lmul, \lmul, vsext.vf4 v24, v8
        .endif
        .if \sew == 64
        OP      \sew, \lmul, \lmul, vzext.vf8 v24, v8
        OP      \sew, \lmul, \lmul, vsext.vf8 v24, v16, v0.t
        .endif

        /* saturating and averaging arithmetic, scaling shifts */
        FIXED   \sew, \lmul, 0, vsaddu.vv v24, v8, v16, v0.t
        FIXED   \sew, \lmul, 0, vsadd.vi v24, v8, -16
        FIXED   \sew, \lmul, 0, vssubu.vx v24, v16, s2
        FIXED   \sew, \lmul, 0, vssub.vv v24, v8, v16, v0.t
        FIXED   \sew, \lmul, 0, vaaddu.vv v24, v8, v16
        FIXED   \sew, \lmul, 1, vaadd.vx v24, v8, s3, v0.t
        FIXED   \sew, \lmul, 2, vasubu.vv v24, v16, v8
        FIXED   \sew, \lmul, 3, vasub.vx v24, v8, s2
        .if \sew < 64
        FIXED   \sew, \lmul, 0, vsmul.vv v24, v8, v16, v0.t
        FIXED   \sew, \lmul, 3, vsmul.vx v24, v16, s3
        .endif
        FIXED   \sew, \lmul, 1, vssrl.vi v24, v8, 5
        FIXED   \sew, \lmul, 2, vssra.vv v24, v16, v8, v0.t
        FIXED   \sew, \lmul, 3, vssra.vx v24, v8, s2
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ operands */
        la      a2, operands
        li      t0, 0x2545f4914f6cdd1d
        li      t1, 0x5851f42d4c957f2d
        li      t2, 0x14057b7ef767814f
        li      t3, 192
1:      mul     t0, t0, t1
        add     t0, t0, t2
        sd      t0, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 1b
        la      a2, operands
        sd      zero, 24(a2)
        li      t0, -1
        sd      t0, 40(a2)
        li      t0, 0x8000000000000000
        sd      t0, 56(a2)
        li      t0, 0x8080808080808080
        sd      t0, 592(a2)
        sd      zero, 600(a2)
        li      t0, 0x8000800080008000
        sd      t0, 1000(a2)
        li      t0, 0xffffffff80000000
        sd      t0, 1008(a2)
        vl8re64.v v8, (a2)
        addi    a2, a2, 512
        vl8re64.v v16, (a2)
        addi    a2, a2, 512
        vsetvli t0, x0, e8, m8, tu, mu
        vlm.v   v0, (a2)

        li      s1, 0x5a5a5a5a5a5a5a5a
        li      s2, 0x80000000fffe0011
        li      s3, 0xfffffffffffffff9
        KEEP_INIT

        /* ------------------------------------------------------------ every SEW and LMUL */
        .irp    sew, 8, 16, 32, 64
        .irp    lmul, 1, 2, 4, 8
        SUITE   \sew, \lmul
        .endr
        .endr
        KEEP_CHECK

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 131072

        .data
        .balign 64
operands:
        .zero   1536
