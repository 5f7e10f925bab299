/* ==========================================================================
 * commit_window.S : a commit that removes windows in use, under traffic
 * ========================================================================== */
#include "nk_test.h"

/* Harts 1 and 2 run in partition 1, regulated to 1/16 flit per cycle so
   that their stores to region R in tile 9 take hundreds of cycles to
   drain. When the SoC moves mtime to 2^32 (marker 1), hart 1 issues two
   512-byte vector stores to R and hart 2 ten posted scalar stores.
   300 cycles later the SoC commits a table in which partition 1 has lost R
   and execute permission on tile 1's code page, and tile 2 has moved to
   partition 2, which has neither R nor execute permission on tile 2's code
   page. After the commit the SoC moves mtime to 2^33 (marker 2).

   Every store issued before the commit was checked under the old table,
   so all of it must land. After marker 2 a store to R faults, and a call
   of the code that each hart ran before, and that is still in its
   instruction cache, takes an instruction access fault. Hart 0, in
   partition 0, is not involved: it keeps reading mtime through the
   commit, and no two of its reads may be more than 300 cycles apart. The
   standalone model leaves out the run-time writes, so there the markers
   never come, the waits end after a fixed number of polls, and the
   program checks the outcome without a commit instead. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm
#define CR_PART(p)      (0x1100 + 0x100 * (p))
#define CR_MTIME_HI     0x001c

#define FLAGS      0x10000f00
#define REGION     0x10120000
#define CODE1      0x10020000
#define CODE2      0x10040000
#define MTIME      (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define READY      0x600df1a6c0ffee77
/* Ten stores pass the tile port before the commit holds the tile. With
   fifteen, the last three were still waiting at the tile port behind the
   regulated ones, were checked after the commit, and faulted, which the
   specification allows. */
#define STORES     10
#define POLLS      4000
#define MAX_GAP    300

        /* ------------------------------------------------------------ tables before the start */
        WINDOW(1, 0, 0x80000, 0x80eff, 7)
        WINDOW(1, 1, 0x02000, 0x0200f, 3)
        WINDOW(1, 2, 0x10000, 0x10000, 3)
        WINDOW(1, 3, 0x10120, 0x10120, 3)
        WINDOW(1, 4, 0x10020, 0x10020, 7)
        WINDOW(1, 5, 0x10040, 0x10040, 7)
        NK_CONFIG CR_PART(1) + 0x84, 0x80000010
        NK_CONFIG CR_PART(1) + 0x88, 8
        NK_CONFIG CR_PART(1) + 0x98, 1
        WINDOW(2, 0, 0x80000, 0x80eff, 7)
        WINDOW(2, 1, 0x02000, 0x0200f, 3)
        WINDOW(2, 2, 0x10000, 0x10000, 3)
        WINDOW(2, 4, 0x10040, 0x10040, 3)
        NK_CONFIG CR_PART(2) + 0x98, 1
        NK_CONFIG NK_CR_TILE_PART, 0x14
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x7

        /* ------------------------------------------------------------ while the harts run */
        NK_CONFIG_RUN 20000, CR_MTIME_HI, 1
        NK_CONFIG_RUN 300, CR_WIN(1, 3) + 8, 0
        NK_CONFIG_RUN 0, CR_WIN(1, 4) + 8, 3
        NK_CONFIG_RUN 0, NK_CR_TILE_PART, 0x24
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x6
        NK_CONFIG_RUN 0, CR_MTIME_HI, 2

/* flags: 0 READY, 8 and 16 commit seen by harts 1 and 2, 24 harts done */

/* Waits until mtime reaches \hi x 2^32 or POLLS reads have passed. */
        .macro  WAIT_MARKER hi
        li      t3, POLLS
        li      t4, \hi
        slli    t4, t4, 32
        li      t5, MTIME
1:      ld      t6, 0(t5)
        bgeu    t6, t4, 2f
        addi    t3, t3, -1
        bnez    t3, 1b
2:
        .endm

        .text
        .globl  main
main:
        mv      s11, a0
        mv      s9, ra
        li      s0, FLAGS
        li      s1, REGION
        beqz    s11, observer
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1

        /* ------------------------------------------------------------ code into the hart's own tile */
        li      s2, CODE1
        li      t0, 2
        bne     s11, t0, 3f
        li      s2, CODE2
3:      la      t0, routine
        la      t1, routine_end
        mv      t2, s2
4:      lw      t3, 0(t0)
        sw      t3, 0(t2)
        addi    t0, t0, 4
        addi    t2, t2, 4
        bltu    t0, t1, 4b
        fence.i
        li      a0, 4
        jalr    ra, 0(s2)
        NK_EXPECT a0, 24, 1

        li      t2, READY
5:      ld      t1, 0(s0)
        bne     t1, t2, 5b
        NK_VECTOR_INIT
        li      t0, 64
        vsetvli zero, t0, e64, m8, tu, mu
        vid.v   v8
        slli    t0, s11, 8
        vadd.vx v8, v8, t0
        vadd.vi v16, v8, 7

        /* ------------------------------------------------------------ traffic right after marker 1 */
        WAIT_MARKER 1
        li      t0, 2
        beq     s11, t0, posted
        vse64.v v8, (s1)
        addi    t1, s1, 512
        vse64.v v16, (t1)
        j       6f
posted:
        addi    t1, s1, 1024
        li      t2, STORES
        li      t3, 0x2000
7:      sd      t3, 0(t1)
        addi    t1, t1, 8
        addi    t3, t3, 1
        addi    t2, t2, -1
        bnez    t2, 7b
6:      WAIT_MARKER 2

        /* ------------------------------------------------------------ after marker 2 */
        /* a store to R, one word per hart */
        slli    t0, s11, 3
        add     t0, t0, s1
        li      t1, 0xdead
        sd      t1, 0x700(t0)
        li      t2, 0
        li      t3, 7
        bne     s10, t3, 8f
        li      t2, 1
8:      slli    t0, s11, 3
        add     t0, t0, s0
        sd      t2, 0(t0)

        /* the cached code faults exactly when the store did */
        li      s10, -1
        li      a0, 3
        jalr    ra, 0(s2)
        beqz    t2, 9f
        NK_EXPECT s10, 1, 2
        j       10f
9:      NK_EXPECT s10, -1, 3
        NK_EXPECT a0, 6, 4
10:     fence
        addi    t0, s0, 24
        li      t1, 1
        amoadd.d zero, t1, (t0)
        mv      ra, s9
        li      a0, 0
        ret

/* factorial of a0 */
        .balign 64
routine:
        li      t0, 1
        mv      t1, a0
11:     mul     t0, t0, t1
        addi    t1, t1, -1
        bnez    t1, 11b
        mv      a0, t0
        ret
routine_end:

        .balign 4
handler:
        csrr    s10, mcause
        li      t6, 1
        bne     s10, t6, 12f
        csrw    mepc, ra
        mret
12:     csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret

        /* ==================================================================
         * Hart 0, partition 0: clears R, runs through the commit, checks R
         * ================================================================== */
observer:
        mv      t0, s1
        li      t1, 2048
13:     sd      zero, 0(t0)
        addi    t0, t0, 8
        addi    t1, t1, -8
        bnez    t1, 13b
        sd      zero, 8(s0)
        sd      zero, 16(s0)
        sd      zero, 24(s0)
        fence
        li      t0, READY
        sd      t0, 0(s0)

        /* mtime read back to back until marker 2, the longest gap kept
           once marker 1 has come */
        li      s3, 0
        li      s4, 2 * POLLS
        li      t4, 1
        slli    t4, t4, 32
        slli    t5, t4, 1
        li      a2, MTIME
        ld      s5, 0(a2)
14:     ld      t6, 0(a2)
        bgeu    t6, t5, 16f
        bltu    s5, t4, 15f
        sub     t1, t6, s5
        bgeu    s3, t1, 15f
        mv      s3, t1
15:     mv      s5, t6
        addi    s4, s4, -1
        bnez    s4, 14b
16:     li      t0, MAX_GAP
        bgeu    s3, t0, slow

        li      t2, 2
17:     ld      t0, 24(s0)
        bne     t0, t2, 17b
        fence

        /* both vector stores and every posted store landed */
        li      t2, 0
        li      t3, 64
18:     slli    t0, t2, 3
        add     t0, t0, s1
        ld      t1, 0(t0)
        addi    t5, t2, 0x100
        bne     t1, t5, lost
        ld      t1, 512(t0)
        addi    t5, t5, 7
        bne     t1, t5, lost
        addi    t2, t2, 1
        bne     t2, t3, 18b
        li      t2, 0
19:     slli    t0, t2, 3
        add     t0, t0, s1
        ld      t1, 1024(t0)
        li      t5, 0x2000
        add     t5, t5, t2
        bne     t1, t5, lost
        addi    t2, t2, 1
        li      t3, STORES
        bne     t2, t3, 19b

        /* a faulted store left its word alone, a permitted one wrote it */
        li      s6, 1
20:     slli    t0, s6, 3
        add     t1, t0, s0
        ld      t2, 0(t1)
        add     t1, t0, s1
        ld      t3, 0x700(t1)
        li      t5, 0xdead
        beqz    t2, 21f
        li      t5, 0
21:     bne     t3, t5, wrong_probe
        addi    s6, s6, 1
        li      t0, 3
        bne     s6, t0, 20b

        /* both harts saw the same table */
        ld      t1, 8(s0)
        ld      t2, 16(s0)
        bne     t1, t2, split

        sd      zero, 0(s0)
        mv      ra, s9
        li      a0, 0
        ret
slow:
        NK_FAIL 20
lost:
        NK_FAIL 21
wrong_probe:
        NK_FAIL 22
split:
        NK_FAIL 23
