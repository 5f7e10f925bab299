/* ==========================================================================
 * vec_store_edges.S : unit-stride stores that cover only part of a block
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* The target starts filled with a pattern, and every store below begins
   or ends inside a 64-byte block of it, so a store that writes a byte
   outside its elements, or below vstart, or under a clear mask bit, leaves
   a difference in the final memory comparison. Each store has a block range
   of its own. */

        .macro  STORE sew, lmul, count, offset, text:vararg
        li      t0, \count
        vsetvli zero, t0, e\sew, \lmul, tu, mu
        la      a3, target + \offset
        \text
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ data and masks */
        vsetvli t0, x0, e8, m8, tu, mu
        PATTERN v8, 7, 0x31
        vsetvli t0, x0, e16, m8, tu, mu
        PATTERN v16, 0x301, 0x1357
        li      t0, 16
        vsetvli zero, t0, e8, m1, tu, mu
        la      a2, mask_bits
        vlm.v   v0, (a2)

        /* ------------------------------------------------------------ one block, head and tail partial */
        STORE   8, m1, 5, 3, vse8.v v8, (a3)
        STORE   64, m1, 1, 64 + 24, vse64.v v16, (a3)

        /* ------------------------------------------------------------ across block boundaries */
        STORE   16, m1, 32, 128 + 10, vse16.v v16, (a3)
        STORE   64, m2, 9, 320 + 8, vse64.v v16, (a3)
        STORE   32, m4, 50, 512 + 4, vse32.v v16, (a3)
        STORE   8, m2, 100, 768 + 63, vse8.v v8, (a3)

        /* ------------------------------------------------------------ masked */
        STORE   32, m1, 16, 960 + 36, vse32.v v16, (a3), v0.t
        STORE   8, m2, 90, 1088 + 5, vse8.v v8, (a3), v0.t

        /* ------------------------------------------------------------ start index */
        li      t0, 100
        vsetvli zero, t0, e8, m2, tu, mu
        la      a3, target + 1280 + 1
        li      t1, 17
        csrw    vstart, t1
        vse8.v  v8, (a3)
        li      t0, 24
        vsetvli zero, t0, e16, m1, tu, mu
        la      a3, target + 1472 + 2
        li      t1, 5
        csrw    vstart, t1
        vse16.v v16, (a3), v0.t

        /* ------------------------------------------------------------ mask store */
        li      t0, 70
        vsetvli zero, t0, e8, m2, tu, mu
        la      a3, target + 1600 + 13
        vsm.v   v0, (a3)

        /* ------------------------------------------------------------ every byte through the retire comparison */
        la      a0, target
        li      a1, 1728
        call    show_bytes

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT

        .data
        .balign 64
mask_bits:
        .dword  0x5a3cc3a5f00f9669, 0x0ff0a55a3cc36996

        .balign 64
target:
        .set    word, 0
        .rept   216
        .dword  0xfedcba9876543210 ^ (word * 0x9e3779b97f4a7c15)
        .set    word, word + 1
        .endr
