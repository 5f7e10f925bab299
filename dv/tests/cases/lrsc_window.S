/* ==========================================================================
 * lrsc_window.S : LR/SC from two partitions on a window they share
 * ========================================================================== */
#include "nk_test.h"

/* Partitions 1 (harts 1 and 2) and 2 (harts 3 and 4) each open their own
   page and share one page in tile 6. Partition 3 (hart 5) may only read the
   shared page. Hart 0 stays in partition 0, prepares the words and checks
   them at the end. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm

#define FLAGS    0x10000f00
#define SHARED   0x100c0000
#define COUNTER  (SHARED + 0x000)
#define AMOS     (SHARED + 0x048)
#define WORD     (SHARED + 0x100)
#define READY    0x600df1a6c0ffee66
#define ROUNDS   40

        WINDOW(1, 0, 0x80000, 0x80eff, 7)
        WINDOW(1, 1, 0x10000, 0x10000, 3)
        WINDOW(1, 2, 0x100c0, 0x100c0, 3)
        WINDOW(1, 3, 0x10020, 0x10020, 3)
        WINDOW(2, 0, 0x80000, 0x80eff, 7)
        WINDOW(2, 1, 0x10000, 0x10000, 3)
        WINDOW(2, 2, 0x100c0, 0x100c0, 3)
        WINDOW(2, 3, 0x10060, 0x10060, 3)
        WINDOW(3, 0, 0x80000, 0x80eff, 7)
        WINDOW(3, 1, 0x10000, 0x10000, 3)
        WINDOW(3, 2, 0x100c0, 0x100c0, 1)
        NK_CONFIG NK_CR_TILE_PART, 0xe94
        NK_CONFIG NK_CR_COMMIT, 0xf
        NK_CONFIG NK_CR_FETCH_EN, 0x3f

/* flags: 0 READY, 8 harts done, 16 and 24 the handshake of harts 1 and 3 */
        .macro  WAIT_FLAG offset, value
        li      t6, \value
1:      ld      t5, \offset(s0)
        bne     t5, t6, 1b
        .endm

        .macro  WAIT_AT_LEAST offset, value
        li      t6, \value
1:      ld      t5, \offset(s0)
        bltu    t5, t6, 1b
        .endm

        .macro  SET_FLAG offset, value
        li      t6, \value
        sd      t6, \offset(s0)
        .endm

        .text
        .globl  main
main:
        mv      s11, a0
        li      s0, FLAGS
        li      s1, COUNTER
        li      s2, AMOS
        li      s3, WORD
        beqz    s11, coordinator
        li      t2, READY
2:      ld      t1, 0(s0)
        bne     t1, t2, 2b
        li      t0, 5
        beq     s11, t0, reader

        /* ------------------------------------------------------------ harts 1 to 4: increments */
        li      s4, ROUNDS
        li      s5, 0
3:      lr.d    t0, (s1)
        addi    t0, t0, 1
        sc.d    t1, t0, (s1)
        add     s5, s5, t1
        bnez    t1, 3b
        li      t1, 1
        amoadd.d zero, t1, (s2)
        addi    s4, s4, -1
        bnez    s4, 3b

        li      t0, 1
        beq     s11, t0, breaker_lr
        li      t0, 3
        beq     s11, t0, breaker_store
        j       done

        /* ------------------------------------------------------------ hart 1 holds reservations */
breaker_lr:
        /* a store to the other half of the word breaks it */
        lr.d    t0, (s3)
        SET_FLAG 16, 1
        WAIT_FLAG 24, 1
        li      t1, 0x1111
        sc.d    t2, t1, (s3)
        NK_EXPECT t2, 1, 1

        /* a store to another word of the bank does not */
        lr.d    t0, (s3)
        SET_FLAG 16, 2
        WAIT_FLAG 24, 2
        sc.d    t2, t1, (s3)
        NK_EXPECT t2, 0, 2

        /* an AMO breaks it. Hart 3 moves the flag from 3 to 4 without
           waiting for this hart, which can therefore miss the value 3. */
        lr.d    t0, (s3)
        SET_FLAG 16, 3
        WAIT_AT_LEAST 24, 3
        sc.d    t2, t1, (s3)
        NK_EXPECT t2, 1, 3

        /* this SC breaks hart 3's reservation */
        WAIT_FLAG 24, 4
        lr.d    t0, (s3)
        li      t1, 0x2222
        sc.d    t2, t1, (s3)
        NK_EXPECT t2, 0, 4
        fence
        SET_FLAG 16, 4
        j       done

        /* ------------------------------------------------------------ hart 3 breaks them */
breaker_store:
        WAIT_FLAG 16, 1
        li      t1, 0x33
        sw      t1, 4(s3)
        fence
        SET_FLAG 24, 1
        WAIT_FLAG 16, 2
        li      t1, 0x44
        sd      t1, 64(s3)
        fence
        SET_FLAG 24, 2
        WAIT_FLAG 16, 3
        li      t1, 0x100
        amoadd.d zero, t1, (s3)
        SET_FLAG 24, 3
        lr.d    t0, (s3)
        SET_FLAG 24, 4
        WAIT_FLAG 16, 4
        li      t1, 0x3333
        sc.d    t2, t1, (s3)
        NK_EXPECT t2, 1, 5
        j       done

        /* ------------------------------------------------------------ hart 5 may only read */
reader:
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1
        lr.d    t0, (s3)
        NK_EXPECT s10, -1, 6
        sc.d    t2, t0, (s3)
        NK_EXPECT s10, 7, 7
        li      s10, -1
        amoadd.d t0, t0, (s1)
        NK_EXPECT s10, 7, 8
        li      s10, -1
        sd      t0, 8(s1)
        NK_EXPECT s10, 7, 9

done:
        fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 0 */
coordinator:
        sd      zero, 0(s1)
        sd      zero, 8(s1)
        sd      zero, 0(s2)
        sd      zero, 0(s3)
        sd      zero, 64(s3)
        sd      zero, 8(s0)
        sd      zero, 16(s0)
        sd      zero, 24(s0)
        fence
        li      t0, READY
        sd      t0, 0(s0)
        WAIT_FLAG 8, 5
        ld      t0, 0(s1)
        NK_EXPECT t0, 4 * ROUNDS, 10
        ld      t0, 8(s1)
        NK_EXPECT t0, 0, 11
        ld      t0, 0(s2)
        NK_EXPECT t0, 4 * ROUNDS, 12
        ld      t0, 0(s3)
        NK_EXPECT t0, 0x2222, 13
        ld      t0, 64(s3)
        NK_EXPECT t0, 0x44, 14
        sd      zero, 0(s0)
        li      a0, 0
        ret

        .balign 4
handler:
        csrr    s10, mcause
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
