/* ==========================================================================
 * part_block.S : blocked accesses of every kind trap and leave memory alone
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Hart 0 runs in partition 1, whose windows open only some pages. Hart 1
   stays in partition 0, which opens everything: it writes a pattern into
   every page hart 0 touches, and after hart 0 is done it checks that no
   blocked access changed a byte and that the permitted ones landed. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm

/* pages of partition 1 */
#define TILE0        0x10000000
#define RW_PAGES     (TILE0 + 0x0000)
#define R_PAGE       (TILE0 + 0x4000)
#define W_PAGE       (TILE0 + 0x5000)
#define RWX_PAGE     (TILE0 + 0x6000)
#define NONE_PAGE    (TILE0 + 0x7000)
#define TILE5        0x100a0000
#define REMOTE_RW    (TILE5 + 0x0000)
#define REMOTE_R     (TILE5 + 0x2000)
#define REMOTE_NONE  (TILE5 + 0x3000)
#define DRAM_R       0x80f00000
#define DRAM_NONE    0x80f01000

        WINDOW(1, 0, 0x80000, 0x80eff, 7)
        WINDOW(1, 1, 0x80f00, 0x80f00, 1)
        WINDOW(1, 2, 0x10000, 0x10003, 3)
        WINDOW(1, 3, 0x10004, 0x10004, 1)
        WINDOW(1, 4, 0x10005, 0x10005, 2)
        WINDOW(1, 5, 0x10006, 0x10006, 7)
        WINDOW(1, 6, 0x100a0, 0x100a1, 3)
        WINDOW(1, 7, 0x100a2, 0x100a2, 1)
        NK_CONFIG NK_CR_TILE_PART, 0x1
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x3

#define FLAGS   (RW_PAGES + 0x3f00)
#define READY   0x600df1a6c0ffee55
#define PATTERN 0x5aa5c33c0ff0e11e

/* Areas hart 1 fills, address and bytes: the first FILLS_CHECKED must
   keep the pattern, the others are read by hart 0 or written by it. */
#define FILLS_CHECKED 9
#define FILLS         12

/* The handler leaves mcause in s10, mtval in s11 and vstart in s8. With
   s6 set it adds s7 to a2 and restarts the instruction; otherwise it skips
   the instruction, or returns to ra after a fetch fault. */
        .macro  EXPECT_TRAP cause, tval, code
        NK_EXPECT s10, \cause, \code
        li      t6, \tval
        beq     s11, t6, 1f
        NK_FAIL \code + 100
1:      li      s10, -1
        .endm

        .macro  EXPECT_NO_TRAP code
        NK_EXPECT s10, -1, \code
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        li      s0, FLAGS
        bnez    a0, checker

        /* ==================================================================
         * Hart 0, partition 1
         * ================================================================== */
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1
        li      s6, 0
        li      t2, READY
1:      ld      t1, 0(s0)
        bne     t1, t2, 1b

        /* ------------------------------------------------------------ local page without a window */
        li      a1, NONE_PAGE
        ld      t0, 0(a1)
        EXPECT_TRAP 5, NONE_PAGE, 1
        sd      t0, 8(a1)
        EXPECT_TRAP 7, NONE_PAGE + 8, 2
        sb      t0, 19(a1)
        EXPECT_TRAP 7, NONE_PAGE + 19, 3
        sh      t0, 22(a1)
        EXPECT_TRAP 7, NONE_PAGE + 22, 4
        addi    a3, a1, 16
        amoadd.d t0, t0, (a3)
        EXPECT_TRAP 7, NONE_PAGE + 16, 5
        addi    a3, a1, 24
        lr.d    t0, (a3)
        EXPECT_TRAP 5, NONE_PAGE + 24, 6

        /* ------------------------------------------------------------ read-only page */
        li      a1, R_PAGE
        ld      t0, 0(a1)
        EXPECT_NO_TRAP 7
        li      t1, PATTERN
        bne     t0, t1, bad_value
        sd      t1, 8(a1)
        EXPECT_TRAP 7, R_PAGE + 8, 8
        addi    a3, a1, 32
        amoswap.w t0, t1, (a3)
        EXPECT_TRAP 7, R_PAGE + 32, 9
        lr.w    t0, (a3)
        EXPECT_NO_TRAP 10
        sc.w    t2, t1, (a3)
        EXPECT_TRAP 7, R_PAGE + 32, 11

        /* ------------------------------------------------------------ write-only page */
        li      a1, W_PAGE
        li      t1, 0x0123456789abcdef
        sd      t1, 0(a1)
        sw      t1, 12(a1)
        EXPECT_NO_TRAP 12
        lw      t0, 0(a1)
        EXPECT_TRAP 5, W_PAGE, 13
        addi    a3, a1, 16
        lr.d    t0, (a3)
        EXPECT_TRAP 5, W_PAGE + 16, 14
        amoor.d t0, t1, (a3)
        EXPECT_TRAP 7, W_PAGE + 16, 15

        /* ------------------------------------------------------------ remote tile */
        li      a1, REMOTE_NONE
        ld      t0, 40(a1)
        EXPECT_TRAP 5, REMOTE_NONE + 40, 16
        sw      t0, 48(a1)
        EXPECT_TRAP 7, REMOTE_NONE + 48, 17
        addi    a3, a1, 56
        amoadd.w t0, t0, (a3)
        EXPECT_TRAP 7, REMOTE_NONE + 56, 18
        li      a1, REMOTE_R
        ld      t0, 8(a1)
        EXPECT_NO_TRAP 19
        li      t1, PATTERN
        bne     t0, t1, bad_value
        sd      t0, 16(a1)
        EXPECT_TRAP 7, REMOTE_R + 16, 20
        li      a1, REMOTE_RW
        sd      t1, 0(a1)
        amoadd.d zero, t1, (a1)
        EXPECT_NO_TRAP 21

        /* ------------------------------------------------------------ DRAM */
        li      a1, DRAM_NONE
        ld      t0, 0(a1)
        EXPECT_TRAP 5, DRAM_NONE, 22
        sd      t0, 8(a1)
        EXPECT_TRAP 7, DRAM_NONE + 8, 23
        li      a1, DRAM_R
        ld      t0, 0(a1)
        EXPECT_NO_TRAP 24
        li      t1, PATTERN
        bne     t0, t1, bad_value
        sh      t0, 8(a1)
        EXPECT_TRAP 7, DRAM_R + 8, 25
        amoadd.d t0, t0, (a1)
        EXPECT_TRAP 7, DRAM_R, 26

        /* ------------------------------------------------------------ instruction fetch */
        li      a1, RWX_PAGE
        call    copy_routine
        li      a1, RW_PAGES + 0x1000
        call    copy_routine
        li      a1, REMOTE_RW + 0x100
        call    copy_routine
        fence.i
        li      a0, 5
        li      t0, RWX_PAGE
        jalr    ra, 0(t0)
        EXPECT_NO_TRAP 27
        NK_EXPECT a0, 120, 28
        li      t0, RW_PAGES + 0x1000
        jalr    ra, 0(t0)
        EXPECT_TRAP 1, RW_PAGES + 0x1000, 29
        li      t0, REMOTE_RW + 0x100
        jalr    ra, 0(t0)
        EXPECT_TRAP 1, REMOTE_RW + 0x100, 30
        li      t0, DRAM_R + 0x40
        jalr    ra, 0(t0)
        EXPECT_TRAP 1, DRAM_R + 0x40, 31

        /* ------------------------------------------------------------ vector loads running into a page */
        /* 16 words from the read-only page into the write-only one fault at
           element 8, and the rest is read from three pages below */
        li      s6, 1
        li      s7, -0x3000
        vsetivli zero, 16, e64, m2, tu, mu
        vmv.v.i v8, 0
        li      a2, W_PAGE - 64
        vle64.v v8, (a2)
        EXPECT_TRAP 5, W_PAGE, 32
        NK_EXPECT s8, 8, 33
        SHOW    v8, 2

        /* remote, running into the read-only page, is permitted */
        li      a2, REMOTE_R - 64
        vle64.v v10, (a2)
        EXPECT_NO_TRAP 34
        SHOW    v10, 2

        /* DRAM, from the read-only page into one without a window */
        li      s7, -0x1000
        li      t0, 32
        vsetvli zero, t0, e32, m2, tu, mu
        li      a2, DRAM_NONE - 40
        vle32.v v12, (a2)
        EXPECT_TRAP 5, DRAM_NONE, 35
        NK_EXPECT s8, 10, 36
        SHOW    v12, 2

        /* ------------------------------------------------------------ vector stores running into a page */
        li      s7, -0x1000
        li      t0, 32
        vsetvli zero, t0, e32, m2, tu, mu
        vid.v   v14
        li      t1, 0x01010101
        vmul.vx v14, v14, t1
        li      a2, R_PAGE - 64
        vse32.v v14, (a2)
        EXPECT_TRAP 7, R_PAGE, 37
        NK_EXPECT s8, 16, 38

        li      a2, REMOTE_R - 24
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v16
        vse64.v v16, (a2)
        EXPECT_TRAP 7, REMOTE_R, 39
        NK_EXPECT s8, 3, 40

        /* indexed: element 5 is the first in the page without a window */
        li      s7, -0x4000
        la      t0, store_offsets
        vsetivli zero, 8, e64, m1, tu, mu
        vle64.v v17, (t0)
        vid.v   v18
        vadd.vi v18, v18, 9
        li      a2, R_PAGE
        vsoxei64.v v18, (a2), v17
        EXPECT_TRAP 7, NONE_PAGE, 41
        NK_EXPECT s8, 5, 42

        /* a vector access to the control region is refused */
        li      s6, 0
        li      a2, NK_CTRL_BASE
        vle64.v v19, (a2)
        EXPECT_TRAP 5, NK_CTRL_BASE, 43

        /* ------------------------------------------------------------ hand over to hart 1 */
        fence
        li      t0, 1
        sd      t0, 8(s0)
2:      ld      t0, 16(s0)
        beqz    t0, 2b
        NK_EXPECT t0, 1, 44
        mv      ra, s9
        li      a0, 0
        ret

bad_value:
        NK_FAIL 45

/* copies the routine to a1 */
copy_routine:
        la      t0, routine
        la      t1, routine_end
3:      lw      t2, 0(t0)
        sw      t2, 0(a1)
        addi    t0, t0, 4
        addi    a1, a1, 4
        bltu    t0, t1, 3b
        ret

/* factorial of a0 */
        .balign 64
routine:
        li      t0, 1
        mv      t1, a0
4:      mul     t0, t0, t1
        addi    t1, t1, -1
        bnez    t1, 4b
        mv      a0, t0
        ret
routine_end:

        .balign 4
handler:
        csrr    s10, mcause
        csrr    s11, mtval
        csrr    s8, vstart
        li      t6, 1
        beq     s10, t6, fetch_fault
        beqz    s6, skip
        add     a2, a2, s7
        mret
skip:
        csrw    vstart, zero
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
fetch_fault:
        csrw    mepc, ra
        mret

        /* ==================================================================
         * Hart 1, partition 0: the pattern before, the check after
         * ================================================================== */
checker:
        sd      zero, 8(s0)
        sd      zero, 16(s0)
        la      s1, fills
        li      s2, FILLS
        li      t1, PATTERN
6:      ld      t2, 0(s1)
        ld      t3, 8(s1)
7:      sd      t1, 0(t2)
        addi    t2, t2, 8
        addi    t3, t3, -8
        bnez    t3, 7b
        addi    s1, s1, 16
        addi    s2, s2, -1
        bnez    s2, 6b
        fence
        li      t0, READY
        sd      t0, 0(s0)

8:      ld      t0, 8(s0)
        beqz    t0, 8b
        fence

        /* blocked pages keep the pattern */
        la      s1, fills
        li      s2, FILLS_CHECKED
        li      t1, PATTERN
9:      ld      t2, 0(s1)
        ld      t3, 8(s1)
10:     ld      t4, 0(t2)
        bne     t4, t1, changed
        addi    t2, t2, 8
        addi    t3, t3, -8
        bnez    t3, 10b
        addi    s1, s1, 16
        addi    s2, s2, -1
        bnez    s2, 9b

        /* permitted writes landed */
        li      t2, W_PAGE
        ld      t4, 0(t2)
        NK_EXPECT t4, 0x0123456789abcdef, 50
        ld      t4, 8(t2)
        NK_EXPECT t4, 0x89abcdef0ff0e11e, 51
        li      t2, REMOTE_RW
        ld      t4, 0(t2)
        NK_EXPECT t4, 2 * PATTERN, 52

        /* tile-port faults are not reported to nk_part */
        li      t2, NK_CTRL_BASE + 0xd000
        lw      t4, 0(t2)
        NK_EXPECT t4, 0, 53

        /* the data vector accesses brought back */
        li      a0, RW_PAGES + 0x3000
        li      a1, 128
        call    show_bytes
        li      a0, RW_PAGES + 0x3fc0
        li      a1, 64
        call    show_bytes
        li      a0, REMOTE_R - 64
        li      a1, 64
        call    show_bytes
        li      a0, TILE5 + 0x1000
        li      a1, 64
        call    show_bytes

        fence
        li      t0, 1
        sd      t0, 16(s0)
        mv      ra, s9
        li      a0, 0
        ret
changed:
        li      a0, 60
        ret

        SHOW_SUPPORT

        .data
        .balign 64
/* indexes from R_PAGE: elements 0 to 4 in the page below, 5 to 7 in the
   page without a window, which the restart moves down by 0x4000 */
store_offsets:
        .dword  -0x1000 + 0x100, -0x1000 + 0x108, -0x1000 + 0x110, -0x1000 + 0x118
        .dword  -0x1000 + 0x120, 0x3000, 0x3008, 0x3010
fills:
        .dword  R_PAGE, 128
        .dword  W_PAGE - 64, 64
        .dword  W_PAGE + 16, 48
        .dword  NONE_PAGE, 128
        .dword  REMOTE_R, 64
        .dword  REMOTE_NONE, 64
        .dword  DRAM_R, 128
        .dword  DRAM_NONE, 64
        .dword  RW_PAGES + 0x2000, 64
        .dword  W_PAGE, 16
        .dword  REMOTE_R - 64, 64
        .dword  DRAM_R + 0xfc0, 64
