/* ==========================================================================
 * vec_fixed.S : fixed-point arithmetic, rounding modes and vxsat
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Runs one instruction with vxsat cleared, then shows the result and vxsat. */
        .macro  SAT op, a, b
        csrwi   vxsat, 0
        \op     v24, \a, \b
        csrr    a5, vxsat
        SHOW    v24
        .endm

        .macro  ROUNDED op, a, b
        .irp    mode, 0, 1, 2, 3
        csrwi   vxrm, \mode
        csrwi   vxsat, 0
        \op     v24, \a, \b
        csrr    a5, vxsat
        SHOW    v24
        .endr
        .endm

        .macro  SUITE sew, narrow
        vsetvli s3, x0, \sew, m1, tu, mu
        PATTERN v8, 0x9e3779b97f4a7c15, 0x7ffffffffffffff0
        PATTERN v16, 0x2545f4914f6cdd1d, 0x8000000000000011
        li      s2, 0x7fffffffffffff85

        SAT     vsaddu.vv, v8, v16
        SAT     vsadd.vv, v8, v16
        SAT     vsadd.vx, v8, s2
        SAT     vsadd.vi, v8, -16
        SAT     vssubu.vv, v8, v16
        SAT     vssub.vv, v8, v16
        SAT     vssub.vx, v16, s2
        ROUNDED vaaddu.vv, v8, v16
        ROUNDED vaadd.vv, v8, v16
        ROUNDED vasubu.vx, v8, s2
        ROUNDED vasub.vv, v8, v16
        ROUNDED vssrl.vi, v8, 3
        ROUNDED vssra.vv, v8, v16
        .if \narrow
        ROUNDED vsmul.vv, v8, v16
        vmv.v.x v25, s2
        vsmul.vv v24, v25, v25
        SHOW    v24
        .endif
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        SUITE   e8, 1
        SUITE   e16, 1
        SUITE   e32, 1
        SUITE   e64, 0

        /* ------------------------------------------------------------ minimum times minimum saturates */
        vsetvli s3, x0, e16, m1, tu, mu
        li      t0, 0x8000
        vmv.v.x v8, t0
        csrwi   vxsat, 0
        vsmul.vv v24, v8, v8
        csrr    a5, vxsat
        NK_EXPECT a5, 1, 1
        SHOW    v24

        /* ------------------------------------------------------------ narrowing clips */
        .irp    sew, e8, e16, e32
        vsetvli s3, x0, \sew, m1, tu, mu
        vsetvli t0, x0, e64, m2, tu, mu
        PATTERN v16, 0x9e3779b97f4a7c15, 0x00000000ffff8001
        vsetvli s3, x0, \sew, m1, tu, mu
        ROUNDED vnclip.wi, v16, 2
        ROUNDED vnclipu.wx, v16, s3
        .endr

        /* ------------------------------------------------------------ vcsr packs vxrm and vxsat */
        csrwi   vcsr, 0x5
        csrr    a6, vxrm
        NK_EXPECT a6, 2, 2
        csrr    a7, vxsat
        NK_EXPECT a7, 1, 3
        csrwi   vcsr, 0

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT
