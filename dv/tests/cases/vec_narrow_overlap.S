/* ==========================================================================
 * vec_narrow_overlap.S : narrowing shift onto its own wide source
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ v4 and v5 written at EEW 32 */
        vsetvli s3, x0, e32, m2, tu, mu
        PATTERN v4, 0x00010203, 0x8a0b0c0d

        /* ------------------------------------------------------------ vnsrl.wi v4, v4, 0 at vl 16 */
        /* The tail of v4 (bytes 32 to 63) holds EEW 32 elements 8 to 15 and
           must survive, while the body is read at EEW 32 and written at 16. */
        vsetivli zero, 16, e16, m1, tu, mu
        vnsrl.wi v4, v4, 0
        SHOW    v4
        SHOW    v5

        /* ------------------------------------------------------------ read back at both widths */
        la      a3, result
        vsetivli zero, 16, e32, m1, tu, mu
        vse32.v v4, (a3)
        li      t0, 32
        vsetvli zero, t0, e16, m1, tu, mu
        addi    a2, a3, 64
        vse16.v v4, (a2)
        mv      a0, a3
        li      a1, 128
        call    show_bytes

        /* ------------------------------------------------------------ shifted and masked, short vl */
        vsetvli s3, x0, e64, m2, tu, mu
        PATTERN v8, 0x0102030405060708, 0x7f00ff00f000ff80
        li      t0, 0x6d
        vsetvli s3, x0, e64, m1, tu, mu
        vmv.s.x v0, t0
        vsetivli zero, 5, e32, m1, tu, mu
        vnsrl.wi v8, v8, 3, v0.t
        SHOW    v8
        SHOW    v9

        /* ------------------------------------------------------------ clip onto its source */
        vsetvli s3, x0, e32, m4, tu, mu
        PATTERN v12, 0x00031007, 0xfff80011
        csrwi   vxrm, 0
        vsetivli zero, 24, e16, m2, tu, mu
        vnclip.wi v12, v12, 4
        SHOW    v12, 4
        csrr    a4, vxsat

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT

        .data
        .balign 64
result: .zero   128
