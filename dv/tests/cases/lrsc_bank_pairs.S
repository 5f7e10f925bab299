/* ==========================================================================
 * lrsc_bank_pairs.S : one hart's reservations in two banks of a tile
 * ========================================================================== */
#include "nk_test.h"

/* Hart 0 alone, on words of its own tile (through the tile port) and of
   tile 5 (through the mesh). A and C lie in bank 0, B in bank 1, and C is
   another row of A's bank. The bank keeps one reservation of the hart per
   bank, but the core sends an SC only to the address of its last LR with
   no trap or xRET since, so an LR of B ends every chance of an SC of A.

   step  sequence                               outcome
   1     LR A, LR B, SC B, SC A                 B succeeds, A fails in the core
   2     LR A, SC A, LR B, SC B                 both succeed
   3     LR A, LR B, LR A, SC A                 succeeds
   4     LR A, SD C, SC A                       succeeds
   5     LR A, SW A+4, SC A                     fails
   6     LR A, AMOADD B, SC A                   succeeds
   7     LR A, AMOADD A, SC A                   fails
   8     LR.D A, SC.W A                         succeeds, low half written
   9     LR.W A+4, SC.W A                       fails in the core
   10    LR A, SC A, SC A                       second fails
   11    LR A, SC B, SC A                       B fails in the core, A either
   12    LR A, ECALL, SC A                      fails in the core
   13    steps 1, 5 and 11 on tile 5 */

#define LOCAL    (NK_SMEM_BASE + 0x0400)
#define REMOTE   (NK_SMEM_BASE + 5 * NK_SMEM_TILE_SIZE + 0x0400)

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1
        li      s1, LOCAL
        li      s7, 0

        /* ------------------------------------------------------------ both tiles */
pass:
        addi    s2, s1, 8
        addi    s3, s1, 64
        sd      zero, 0(s1)
        sd      zero, 0(s2)
        sd      zero, 0(s3)
        li      s4, 0x1111
        li      s5, 0x2222

        /* step 1 */
        lr.d    t0, (s1)
        lr.d    t0, (s2)
        sc.d    t1, s5, (s2)
        NK_EXPECT t1, 0, 1
        sc.d    t1, s4, (s1)
        NK_EXPECT t1, 1, 2
        ld      t0, 0(s1)
        NK_EXPECT t0, 0, 3
        ld      t0, 0(s2)
        NK_EXPECT t0, 0x2222, 4
        bnez    s7, step5

        /* step 2 */
        lr.d    t0, (s1)
        sc.d    t1, s4, (s1)
        NK_EXPECT t1, 0, 5
        lr.d    t0, (s2)
        sc.d    t1, s4, (s2)
        NK_EXPECT t1, 0, 6
        ld      t0, 0(s2)
        NK_EXPECT t0, 0x1111, 7

        /* step 3 */
        lr.d    t0, (s1)
        lr.d    t0, (s2)
        lr.d    t0, (s1)
        sc.d    t1, s5, (s1)
        NK_EXPECT t1, 0, 8
        ld      t0, 0(s1)
        NK_EXPECT t0, 0x2222, 9

        /* step 4 */
        lr.d    t0, (s1)
        sd      s4, 0(s3)
        sc.d    t1, s4, (s1)
        NK_EXPECT t1, 0, 10

        /* step 5 */
step5:
        lr.d    t0, (s1)
        sw      s5, 4(s1)
        sc.d    t1, zero, (s1)
        NK_EXPECT t1, 1, 11
        lwu     t0, 4(s1)
        NK_EXPECT t0, 0x2222, 12
        bnez    s7, step11

        /* step 6 */
        li      t2, 5
        lr.d    t0, (s1)
        amoadd.d zero, t2, (s2)
        sc.d    t1, s4, (s1)
        NK_EXPECT t1, 0, 13

        /* step 7 */
        lr.d    t0, (s1)
        amoadd.d zero, t2, (s1)
        sc.d    t1, zero, (s1)
        NK_EXPECT t1, 1, 14
        ld      t0, 0(s1)
        NK_EXPECT t0, 0x1116, 15

        /* step 8 */
        li      t2, -1
        sd      t2, 0(s1)
        lr.d    t0, (s1)
        sc.w    t1, zero, (s1)
        NK_EXPECT t1, 0, 16
        ld      t0, 0(s1)
        NK_EXPECT t0, 0xffffffff00000000, 17

        /* step 9 */
        addi    t3, s1, 4
        lr.w    t0, (t3)
        sc.w    t1, zero, (s1)
        NK_EXPECT t1, 1, 18

        /* step 10 */
        lr.d    t0, (s1)
        sc.d    t1, s4, (s1)
        NK_EXPECT t1, 0, 19
        sc.d    t1, s5, (s1)
        NK_EXPECT t1, 1, 20
        ld      t0, 0(s1)
        NK_EXPECT t0, 0x1111, 21

        /* step 11: the second SC may fail in the core or succeed at its
           bank, and memory must agree with its result */
step11:
        sd      zero, 0(s1)
        lr.d    t0, (s1)
        sc.d    t1, s5, (s2)
        NK_EXPECT t1, 1, 22
        sc.d    t1, s4, (s1)
        ld      t0, 0(s1)
        beqz    t1, 1f
        NK_EXPECT t1, 1, 23
        NK_EXPECT t0, 0, 24
        j       2f
1:      NK_EXPECT t0, 0x1111, 25
2:      bnez    s7, finish

        /* step 12 */
        lr.d    t0, (s1)
        ecall
        NK_EXPECT s10, 11, 26
        sc.d    t1, s5, (s1)
        NK_EXPECT t1, 1, 27

        /* step 13 */
        li      s1, REMOTE
        li      s7, 1
        j       pass

finish:
        NK_EXPECT s10, 11, 28
        li      a0, 0
        ret

/* An ecall leaves mcause in s10 and skips the instruction. */
        .balign 4
handler:
        csrr    s10, mcause
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
