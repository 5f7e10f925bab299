/* ==========================================================================
 * vec_mask_data.S : v0 read as the mask and as data by one instruction
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every register is reloaded at EEW 64 before each case, so v0 is read at
   another width both as the mask and as a source. vl is below VLMAX, so
   tail and masked-off elements must keep their bytes. */

        .macro  RELOAD
        vsetvli t0, x0, e64, m8, tu, mu
        la      a2, operands
        vle64.v v0, (a2)
        vle64.v v8, (a2)
        addi    a2, a2, 512
        vle64.v v16, (a2)
        vle64.v v24, (a2)
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        /* ------------------------------------------------------------ operands */
        la      a2, operands
        li      t0, 0x2545f4914f6cdd1d
        li      t1, 0x5851f42d4c957f2d
        li      t2, 0x14057b7ef767814f
        li      t3, 128
1:      mul     t0, t0, t1
        add     t0, t0, t2
        sd      t0, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 1b

        /* ------------------------------------------------------------ v0 as mask and as data */
        .irp    sew, 8, 16, 32, 64
        RELOAD
        li      t0, 500 / \sew
        vsetvli zero, t0, e\sew, m1, tu, mu
        vadd.vv v4, v0, v8, v0.t
        KEEP    v4
        RELOAD
        li      t0, 500 / \sew
        vsetvli zero, t0, e\sew, m1, tu, mu
        vmerge.vvm v4, v0, v9, v0
        KEEP    v4
        .endr
        KEEP_CHECK

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 2048

        .data
        .balign 64
operands:
        .zero   1024
