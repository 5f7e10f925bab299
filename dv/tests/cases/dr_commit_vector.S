/* ==========================================================================
 * dr_commit_vector.S : commits against a queue of vector stores
 * ========================================================================== */
#include "nk_test.h"

/* Hart 1 runs in partition 1, regulated to 1/8 flit per cycle, and issues
   sixteen 256-byte vector stores to tile 9 in a row, alternating between
   region A, which stays open, and region R, whose window the SoC switches
   by a commit. The sequencer queue fills, so the later stores wait at WB
   for their check while the earlier ones drain. Each round starts when the
   SoC moves mtime to round x 2^32 and commits after a different delay:
   round 1 closes R, round 2 opens it again, round 3 closes it.

   A store checked before the commit must land in full, and one checked
   after it must trap with vstart 0 when R is closed and land when it is
   open. So in a round that closes R the stores to R land up to some point
   and trap from there on, and in a round that opens it they trap up to
   some point and land from there on. Round 3 commits while the queue is
   full, so it must have stores to R of both kinds. Hart 0, in partition
   0, clears R first, checks every slot at the end and reads mtime through
   every commit, no two reads more than MAX_GAP cycles apart. The
   standalone model leaves out the run-time writes, so there the waits end
   after POLLS reads and R stays open. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm
#define CR_PART(p)      (0x1100 + 0x100 * (p))
#define CR_MTIME_HI     0x001c

#define FLAGS      0x10000f00
#define TRAPS      0x10000e00
#define REGION_A   0x10120000
#define REGION_R   0x10122000
#define MTIME      (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define READY      0x600df1a6c0ffee21
#define ROUNDS     3
#define STORES     16
#define SLOT       256
#define POLLS      6000
#define MAX_GAP    300

        /* ------------------------------------------------------------ tables before the start */
        WINDOW(1, 0, 0x80000, 0x80eff, 7)
        WINDOW(1, 1, 0x02000, 0x0200f, 3)
        WINDOW(1, 2, 0x10000, 0x10000, 3)
        WINDOW(1, 3, 0x10120, 0x10121, 3)
        WINDOW(1, 4, 0x10122, 0x10123, 3)
        NK_CONFIG CR_PART(1) + 0x84, 0x80000020
        NK_CONFIG CR_PART(1) + 0x88, 8
        NK_CONFIG CR_PART(1) + 0x98, 1
        NK_CONFIG NK_CR_TILE_PART, 0x4
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x3

        /* ------------------------------------------------------------ while the harts run */
        NK_CONFIG_RUN 8000, CR_MTIME_HI, 1
        NK_CONFIG_RUN 40, CR_WIN(1, 4) + 8, 0
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x2
        NK_CONFIG_RUN 9000, CR_MTIME_HI, 2
        NK_CONFIG_RUN 300, CR_WIN(1, 4) + 8, 3
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x2
        NK_CONFIG_RUN 9000, CR_MTIME_HI, 3
        NK_CONFIG_RUN 1100, CR_WIN(1, 4) + 8, 0
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x2
        NK_CONFIG_RUN 9000, CR_MTIME_HI, 4

/* FLAGS: 0 READY, 8 hart 1 done. TRAPS: one byte per store, 1 if it trapped. */

        .text
        .globl  main
main:
        mv      s11, a0
        mv      s9, ra
        li      s0, FLAGS
        beqz    s11, observer
        la      t0, handler
        csrw    mtvec, t0
        NK_VECTOR_INIT

        li      t2, READY
1:      ld      t1, 0(s0)
        bne     t1, t2, 1b
        li      t0, SLOT / 8
        vsetvli zero, t0, e64, m4, tu, mu
        vid.v   v4

        /* ==================================================================
         * Hart 1, partition 1: three rounds of sixteen stores
         * ================================================================== */
        li      s1, 1
round:
        mv      a0, s1
        call    wait_marker
        li      s2, 0
        /* s5 next slot of A, s6 next slot of R, s7 trap flags of the round */
        addi    t0, s1, -1
        li      t1, SLOT * STORES / 2
        mul     t0, t0, t1
        li      s5, REGION_A
        add     s5, s5, t0
        li      s6, REGION_R
        add     s6, s6, t0
        addi    t0, s1, -1
        slli    t0, t0, 4
        li      s7, TRAPS
        add     s7, s7, t0
2:      slli    t0, s1, 16
        slli    t1, s2, 8
        add     t0, t0, t1
        vadd.vx v8, v4, t0
        andi    t0, s2, 1
        bnez    t0, 3f
        vse64.v v8, (s5)
        addi    s5, s5, SLOT
        j       4f
3:      vse64.v v8, (s6)
        addi    s6, s6, SLOT
4:      addi    s2, s2, 1
        li      t0, STORES
        bne     s2, t0, 2b
        fence

        /* ------------------------------------------------------------ one switch of R per round */
        /* t3 is the state of R at the start of the round (1 open, 0
           closed). A store to R that behaves as at the start gives 1 in
           t2, and once one has given 0 none may give 1 again. */
        andi    t3, s1, 1
        li      s2, 0
        li      t4, 1
        li      s3, 0
5:      add     t0, s7, s2
        lbu     t1, 0(t0)
        andi    t2, s2, 1
        bnez    t2, 6f
        bnez    t1, stray_trap
        j       7f
6:      add     s3, s3, t1
        xor     t2, t1, t3
        bltu    t4, t2, switched_back
        mv      t4, t2
7:      addi    s2, s2, 1
        li      t0, STORES
        bne     s2, t0, 5b

        addi    s1, s1, 1
        li      t0, ROUNDS + 1
        bne     s1, t0, round

        /* With the commits, the switch of round 3 falls inside the stream:
           some stores to R land and some trap. */
        li      a0, ROUNDS + 1
        call    wait_marker
        li      t0, MTIME
        ld      t1, 0(t0)
        srli    t1, t1, 32
        li      t0, ROUNDS + 1
        bltu    t1, t0, 8f
        beqz    s3, no_switch
        li      t0, STORES / 2
        beq     s3, t0, no_switch
8:      fence
        li      t0, 1
        sd      t0, 8(s0)
        mv      ra, s9
        li      a0, 0
        ret

stray_trap:
        NK_FAIL 1
switched_back:
        NK_FAIL 2
no_switch:
        NK_FAIL 4

/* Waits until mtime reaches a0 x 2^32 or POLLS reads have passed. */
wait_marker:
        li      t3, POLLS
        slli    t4, a0, 32
        li      t5, MTIME
1:      ld      t6, 0(t5)
        bgeu    t6, t4, 2f
        addi    t3, t3, -1
        bnez    t3, 1b
2:      ret

/* A store to R that faults records its trap and is skipped. The whole slot
   lies in one page, so the fault is at element 0. */
        .balign 4
handler:
        csrr    t6, mcause
        li      t5, 7
        bne     t6, t5, unexpected
        csrr    t6, vstart
        bnez    t6, unexpected
        csrr    t6, mtval
        bne     t6, s6, unexpected
        add     t6, s7, s2
        li      t5, 1
        sb      t5, 0(t6)
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
unexpected:
        NK_FAIL 3

        /* ==================================================================
         * Hart 0, partition 0: clears R, reads mtime, checks every slot
         * ================================================================== */
observer:
        li      t0, REGION_R
        li      t1, SLOT * STORES / 2 * ROUNDS
9:      sd      zero, 0(t0)
        addi    t0, t0, 8
        addi    t1, t1, -8
        bnez    t1, 9b
        li      t0, TRAPS
        li      t1, STORES * ROUNDS
10:     sb      zero, 0(t0)
        addi    t0, t0, 1
        addi    t1, t1, -1
        bnez    t1, 10b
        sd      zero, 8(s0)
        fence
        li      t0, READY
        sd      t0, 0(s0)

        /* mtime read back to back from marker 1 until hart 1 is done */
        li      s3, 0
        li      t4, 1
        slli    t4, t4, 32
        li      a2, MTIME
        ld      s5, 0(a2)
11:     ld      t6, 0(a2)
        bltu    s5, t4, 12f
        /* the markers move only the upper half */
        subw    t1, t6, s5
        slli    t1, t1, 32
        srli    t1, t1, 32
        bgeu    s3, t1, 12f
        mv      s3, t1
12:     mv      s5, t6
        ld      t0, 8(s0)
        beqz    t0, 11b
        li      t0, MAX_GAP
        bgeu    s3, t0, slow
        fence

        /* every slot of A holds its store, a slot of R its store or zero */
        li      s1, 1
13:     li      s2, 0
        addi    t0, s1, -1
        li      t1, SLOT * STORES / 2
        mul     t0, t0, t1
        li      s5, REGION_A
        add     s5, s5, t0
        li      s6, REGION_R
        add     s6, s6, t0
14:     andi    t0, s2, 1
        mv      a3, s5
        beqz    t0, 15f
        mv      a3, s6
15:     addi    t0, s1, -1
        slli    t0, t0, 4
        add     t0, t0, s2
        li      t1, TRAPS
        add     t0, t0, t1
        lbu     a4, 0(t0)
        slli    a5, s1, 16
        slli    t1, s2, 8
        add     a5, a5, t1
        li      t2, 0
16:     slli    t0, t2, 3
        add     t0, t0, a3
        ld      t1, 0(t0)
        add     t3, a5, t2
        beqz    a4, 17f
        li      t3, 0
17:     bne     t1, t3, wrong_slot
        addi    t2, t2, 1
        li      t0, SLOT / 8
        bne     t2, t0, 16b
        andi    t0, s2, 1
        bnez    t0, 18f
        addi    s5, s5, SLOT
        j       19f
18:     addi    s6, s6, SLOT
19:     addi    s2, s2, 1
        li      t0, STORES
        bne     s2, t0, 14b
        addi    s1, s1, 1
        li      t0, ROUNDS + 1
        bne     s1, t0, 13b

        sd      zero, 0(s0)
        mv      ra, s9
        li      a0, 0
        ret
slow:
        NK_FAIL 20
wrong_slot:
        NK_FAIL 21
