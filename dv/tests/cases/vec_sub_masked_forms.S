/* ==========================================================================
 * vec_sub_masked_forms.S : forms that ran only unmasked, masked and not
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Each combination of SEW and LMUL runs with vl three below VLMAX under one
   tail and mask policy. Half of the forms run masked and the other half
   unmasked, the halves swapping from one combination to the next, so every
   form runs both ways. vxrm steps through the four modes, and vxsat and
   the vl of each fault-only-first load are kept beside the results. */

        .macro  SETUP sew, lmul, tail, mask, rm
        li      t0, (512 / \sew) * \lmul - 3
        vsetvli s4, t0, e\sew, m\lmul, \tail, \mask
        li      t1, \rm
        csrw    vxrm, t1
        csrw    vxsat, zero
        .endm

        .macro  SCALAR reg
        sd      \reg, 0(s11)
        addi    s11, s11, 64
        .endm

        .macro  SINGLE sew, lmul, m
        OPM     \m, vsadd.vv v8, v16, v24
        KEEP    v8, \lmul
        START   3
        OPM     1-\m, vssubu.vv v8, v24, v16
        KEEP    v8, \lmul
        OPM     \m, vssub.vx v8, v16, s6
        KEEP    v8, \lmul
        OPM     1-\m, vasubu.vv v8, v16, v24
        KEEP    v8, \lmul
        .if     \sew < 64
        START   2
        OPM     \m, vmulh.vv v8, v24, v16
        KEEP    v8, \lmul
        .endif
        csrr    t2, vxsat
        SCALAR  t2
        .endm

        .macro  MASKS m
        OPM     \m, vmsleu.vx v1, v16, s6
        KEEP    v1
        START   4
        OPM     1-\m, vmsleu.vx v1, v24, s7
        KEEP    v1
        OPM     1-\m, vmsne.vx v1, v16, s6
        KEEP    v1
        .endm

        .macro  WIDE lmul, m
        OPM     \m, vwmul.vx v8, v16, s6
        KEEP    v8, 2 * \lmul
        START   5
        OPM     1-\m, vwmulu.vx v8, v24, s6
        KEEP    v8, 2 * \lmul
        OPM     \m, vwmaccsu.vv v8, v24, v16
        KEEP    v8, 2 * \lmul
        OPM     1-\m, vwaddu.wv v8, v16, v24
        KEEP    v8, 2 * \lmul
        START   1
        OPM     \m, vwaddu.wx v8, v16, s6
        KEEP    v8, 2 * \lmul
        OPM     1-\m, vwsubu.wx v8, v16, s7
        KEEP    v8, 2 * \lmul
        OPM     \m, vnsra.wi v8, v16, 5
        KEEP    v8, \lmul
        START   2
        OPM     1-\m, vnsra.wi v8, v24, 17
        KEEP    v8, \lmul
        .endm

/* the data group of an EEW load at SEW and LMUL, one register at least */
        .macro  FF eew, sew, lmul, m
        .if     (\eew * \lmul) <= (8 * \sew)
        OPM     \m, vle\eew\()ff.v v8, (s5)
        csrr    t2, vl
        SCALAR  t2
        .if     (\eew * \lmul) <= \sew
        KEEP    v8
        .else
        KEEP    v8, (\eew * \lmul) / \sew
        .endif
        .endif
        .endm

        .macro  LOADS sew, lmul, m
        FF      8, \sew, \lmul, \m
        FF      16, \sew, \lmul, 1-\m
        START   3
        FF      32, \sew, \lmul, \m
        FF      64, \sew, \lmul, 1-\m
        .endm

        .macro  COMBO sew, lmul, tail, mask, rm, m
        SETUP   \sew, \lmul, \tail, \mask, \rm
        SINGLE  \sew, \lmul, \m
        MASKS   \m
        .if     \sew < 64 && \lmul < 8
        WIDE    \lmul, \m
        .endif
        LOADS   \sew, \lmul, \m
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        RANDOM_VREGS
        la      s5, source
        vs8r.v  v16, (s5)
        RANDOM_MASK
        KEEP_INIT
        li      s6, 0xa3c4e5f60718293b
        li      s7, 0x00000000ffff8001

        /* ------------------------------------------------------------ SEW and LMUL */
        COMBO   8, 1, tu, ma, 0, 0
        COMBO   16, 2, ta, mu, 1, 1
        COMBO   32, 4, ta, ma, 2, 0
        COMBO   64, 8, tu, mu, 3, 1
        COMBO   8, 8, ta, ma, 1, 1
        COMBO   16, 1, tu, mu, 2, 0
        COMBO   32, 2, tu, ma, 3, 1
        COMBO   64, 1, ta, mu, 0, 0

        KEEP_CHECK
        li      a0, 0
        ret

/* within one page, so that QEMU's fault-only-first load finds every
   element's page mapped and does not shorten vl, which RVV 1.0 allows */
        .data
        .balign 4096
source:
        .zero   512

        KEEP_AREA 415 * 64
