/* ==========================================================================
 * vec_unit_stride.S : unit-stride, mask and whole-register accesses
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

        .macro  LOAD_STORE sew, lmul, regs, count, offset
        li      t0, \count
        vsetvli s3, t0, e\sew, \lmul, tu, mu
        vmv.v.i v8, -1
        la      a2, source + \offset
        vle\sew\().v v8, (a2)
        la      a3, target + \offset + 8
        vse\sew\().v v8, (a3)
        SHOW    v8, \regs
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ source data */
        la      a2, source
        li      t0, 0x0f1e2d3c4b5a6978
        li      t1, 0x0101010101010101
        li      t2, 256
1:      sd      t0, 0(a2)
        add     t0, t0, t1
        addi    a2, a2, 8
        addi    t2, t2, -1
        bnez    t2, 1b

        /* ------------------------------------------------------------ every width, aligned and not */
        LOAD_STORE 8, m1, 1, 37, 3
        LOAD_STORE 8, m2, 2, 128, 64
        LOAD_STORE 16, m1, 1, 32, 6
        LOAD_STORE 16, m4, 4, 77, 130
        LOAD_STORE 32, m2, 2, 29, 12
        LOAD_STORE 32, m8, 8, 128, 0
        LOAD_STORE 64, m1, 1, 5, 40
        LOAD_STORE 64, m8, 8, 64, 256

        /* ------------------------------------------------------------ masked, tail undisturbed */
        li      t0, 45
        vsetvli s3, t0, e32, m4, tu, mu
        la      a2, mask_bits
        vlm.v   v0, (a2)
        vmv.v.i v8, 7
        la      a2, source + 20
        vle32.v v8, (a2), v0.t
        SHOW    v8, 4
        la      a3, target + 1024
        vse32.v v8, (a3), v0.t
        vsm.v   v0, (a3)

        /* ------------------------------------------------------------ start index */
        li      t0, 40
        vsetvli s3, t0, e8, m1, tu, mu
        vmv.v.i v12, 0
        csrwi   vstart, 9
        la      a2, source
        vle8.v  v12, (a2)
        csrr    a4, vstart
        NK_EXPECT a4, 0, 1
        SHOW    v12

        /* ------------------------------------------------------------ whole registers */
        la      a2, source + 64
        vl2re32.v v14, (a2)
        vl1re8.v v20, (a2)
        vl4re64.v v24, (a2)
        SHOW    v14, 2
        SHOW    v24, 4
        la      a3, target + 2048
        vs2r.v  v14, (a3)
        vs8r.v  v24, (a3)

        /* ------------------------------------------------------------ read back everything stored */
        la      a0, target
        li      a1, 3072
        call    show_bytes

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT

        .data
        .balign 64
mask_bits:
        .dword  0x96e1b4a5f00f3cc3
source: .zero   2048
target: .zero   3072
