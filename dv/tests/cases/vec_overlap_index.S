/* ==========================================================================
 * vec_overlap_index.S : indexed loads onto their own index group
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* An indexed load may overlap its index group where the index EEW differs:
   a narrow index in the top of the destination group, or the destination
   on the lowest register of a wide index group. Each case runs with tail,
   masked-off or prestart elements in the shared register. Every register
   is kept after the load, and again after a younger instruction reads the
   destination group at its own width. */

        .macro  SETVL sew, lmul, vl, vstart
        li      t0, \vl
        vsetvli zero, t0, e\sew, m\lmul, tu, mu
        .if     \vstart
        li      t0, \vstart
        csrw    vstart, t0
        .endif
        .endm

/* index i of the group is ((i * 37) & mask) << 3 at EEW eew */
        .macro  INDEX eew, lmul, vreg, mask
        vsetvli t0, x0, e\eew, m\lmul, tu, mu
        vid.v   v\vreg
        li      t1, 37
        vmul.vx v\vreg, v\vreg, t1
        li      t1, \mask
        vand.vx v\vreg, v\vreg, t1
        vsll.vi v\vreg, v\vreg, 3
        .endm

        .macro  AFTER sew, lmul, regs
        KEEP_ALL
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v16, v8, 1
        KEEP    v16, \regs
        .endm

/* narrow index in the top of an EEW 64, LMUL 8 destination */
        .macro  TOP eew, lmul, vreg, mask, vl, vstart, masked
        RANDOM_VREGS
        RANDOM_MASK
        INDEX   \eew, \lmul, \vreg, \mask
        SETVL   64, 8, \vl, \vstart
        .if     \masked
        vluxei\eew\().v v8, (s2), v\vreg, v0.t
        .else
        vluxei\eew\().v v8, (s2), v\vreg
        .endif
        AFTER   64, 8, 8
        .endm

/* destination on the lowest register of an EEW 64 index group */
        .macro  BASE sew, lmul, regs, ilmul, vl, vstart, masked
        RANDOM_VREGS
        RANDOM_MASK
        INDEX   64, \ilmul, 8, 255
        SETVL   \sew, \lmul, \vl, \vstart
        .if     \masked
        vluxei64.v v8, (s2), v8, v0.t
        .else
        vluxei64.v v8, (s2), v8
        .endif
        AFTER   \sew, \lmul, \regs
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        /* ------------------------------------------------------------ table of 2 KiB */
        la      s2, table
        mv      a2, s2
        li      t0, 0x2545f4914f6cdd1d
        li      t1, 0x5851f42d4c957f2d
        li      t2, 0x14057b7ef767814f
        li      t3, 256
1:      mul     t0, t0, t1
        add     t0, t0, t2
        sd      t0, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 1b

        /* ------------------------------------------------------------ index EEW 8 in v15 */
        TOP     8, 1, 15, 31, 60, 0, 0
        TOP     8, 1, 15, 31, 64, 0, 1
        TOP     8, 1, 15, 31, 62, 58, 0
        TOP     8, 1, 15, 31, 64, 20, 1

        /* ------------------------------------------------------------ index EEW 16 in v14 and v15 */
        TOP     16, 2, 14, 255, 60, 0, 0
        TOP     16, 2, 14, 255, 64, 0, 1
        TOP     16, 2, 14, 255, 61, 50, 0

        /* ------------------------------------------------------------ index EEW 32 in v12 to v15 */
        TOP     32, 4, 12, 255, 60, 0, 0
        TOP     32, 4, 12, 255, 64, 0, 1
        TOP     32, 4, 12, 255, 63, 45, 0

        /* ------------------------------------------------------------ index EEW 64 from v8, data EEW 8 to 32 */
        BASE    8, 1, 1, 8, 10, 0, 0
        BASE    8, 1, 1, 8, 64, 0, 1
        BASE    8, 1, 1, 8, 40, 5, 0
        BASE    16, 1, 1, 4, 21, 0, 0
        BASE    16, 2, 2, 8, 64, 0, 1
        BASE    16, 2, 2, 8, 50, 13, 0
        BASE    32, 2, 2, 4, 30, 0, 1
        BASE    32, 4, 4, 8, 60, 0, 0
        BASE    32, 4, 4, 8, 64, 37, 1

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 19 * 2048 + 19 * 512

        .data
        .balign 64
table:
        .zero   2048
