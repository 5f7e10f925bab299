/* ==========================================================================
 * lhm_spare_bad.S : an unused spare fails, then an active lane of its tile
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* Run with +wear0=3,4,every +wear1=3,0,every,2: the spare of tile 3 (slot
   4) fails every test, and slot 0 passes its first test and fails from its
   second on. The spare's confirmed fail marks it UNUSABLE without a map
   request and raises SPARE_BAD. Slot 0's confirmed fail then finds no
   usable spare: slot 0 joins WORN, stays mapped, no slice is copied, and
   EXHAUSTED is raised (Section 13.9 of the specification). Hart 3 keeps
   the lanes of tile 3 busy with vector work whose results are read back
   for the retire comparison. Hart 0, the safety partition, takes both
   interrupts and checks the history. */

#define TILE        3
#define WORN_SLOT   0
#define SPARE_SLOT  4
#define FAST_STEP   5
#define RING        (NK_SMEM_BASE + 0x10000)
#define RING_SIZE   64
#define AFTER       10
#define CAUSE_WAIT  60000

#define FLAGS       (NK_SMEM_BASE + 0xf80)
#define READY       0x5a5e0b0d5fa11ed0
#define WORK_AT     0x1000

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_TICK, 63
        NK_CONFIG NK_CR_LHM_INTERVAL, 0x0303
        NK_CONFIG NK_CR_LHM_DEPTH, 0
        NK_CONFIG NK_CR_LHM_IDLE, 2
        NK_CONFIG NK_CR_LHM_STEPS, FAST_STEP
        NK_CONFIG NK_CR_LHM_TILE_EN, 1 << TILE
        NK_CONFIG NK_CR_LHM_HIST_BASE_LO, RING
        NK_CONFIG NK_CR_LHM_HIST_SIZE, RING_SIZE
        NK_CONFIG NK_CR_LHM_HIST_CTRL, 1
        NK_CONFIG NK_CR_SAFE_ENABLE, NK_IRQ_FENCED | NK_IRQ_EXHAUSTED | NK_IRQ_SPARE_BAD
        NK_CONFIG NK_CR_LHM_CTRL, 1
        NK_CONFIG NK_CR_FETCH_EN, (1 << TILE) | 1

        NK_LHM_EXPECT NK_CR_LHM_LANE_CFG(TILE), 0xffffffff, NK_LHM_MAP_IDENTITY | NK_LHM_UNUSABLE(SPARE_SLOT) | NK_LHM_WORN(WORN_SLOT), NK_LHM_MAP_IDENTITY | NK_LHM_UNUSABLE(SPARE_SLOT) | NK_LHM_WORN(WORN_SLOT)
        NK_LHM_EXPECT NK_CR_IRQ_STATUS, 0x16, 0, 0

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        mv      s8, a0
        li      s10, FLAGS
        li      t2, READY
        bnez    s8, worker

        /* ==================================================================
         * Hart 0: the safety partition
         * ================================================================== */
        LHM_SAFETY_START RING, RING_SIZE
        sd      zero, 8(s10)
        fence
        sd      t2, 0(s10)

        /* SPARE_BAD and then EXHAUSTED; a handler that runs after both
           pulses sees them in one interrupt, so the first logged cause must
           hold SPARE_BAD and all of them together both bits */
        la      s0, lhm_causes
        csrr    s1, mcycle
1:      ld      t3, 0(s0)
        li      t4, 0
        mv      t5, s0
        beqz    t3, 3f
2:      addi    t5, t5, 8
        ld      t0, 0(t5)
        or      t4, t4, t0
        addi    t3, t3, -1
        bnez    t3, 2b
3:      andi    t4, t4, 0x16
        li      t1, NK_IRQ_SPARE_BAD | NK_IRQ_EXHAUSTED
        beq     t4, t1, 4f
        bne     t4, zero, 5f
6:      csrr    t0, mcycle
        sub     t0, t0, s1
        li      t1, CAUSE_WAIT
        bltu    t0, t1, 1b
        /* code 20 with no interrupt, 21 with one, and so on */
        ld      a0, 0(s0)
        addi    a0, a0, 20
        j       nk_exit
5:      li      t1, NK_IRQ_SPARE_BAD
        beq     t4, t1, 6b
        j       bad_causes
4:      ld      t0, 8(s0)
        andi    t0, t0, NK_IRQ_SPARE_BAD
        beqz    t0, bad_first_cause

        /* ------------------------------------------------------------ history */
        /* s2: 0 before the spare's fail, 1 after it, 2 after slot 0's;
           s3: entries read in state 2 */
        li      s2, 0
        li      s3, 0
3:      call    ring_next
        HE_FIELD t0, a1, HE_TILE_SHIFT, 4
        li      t1, TILE
        bne     t0, t1, bad_tile
        HE_FIELD t0, a1, HE_TEMP_SHIFT, 8
        li      t1, TEMP_CODE
        bne     t0, t1, bad_temperature
        HE_FIELD s4, a1, HE_SLOT_SHIFT, 3
        HE_FIELD s5, a1, HE_FAIL_SHIFT, 1
        HE_FIELD s6, a1, HE_RETEST_SHIFT, 1
        li      t1, 2
        beq     s2, t1, after_both
        li      t1, SPARE_SLOT
        beq     s4, t1, spare_entry
        li      t1, WORN_SLOT
        beq     s4, t1, worn_entry
        bnez    s5, bad_healthy
        j       3b

spare_entry:
        bnez    s2, bad_spare_tested
        call    confirmed_pair
        li      s2, 1
        j       3b

worn_entry:
        beqz    s5, 4f
        beqz    s2, bad_order
        call    confirmed_pair
        li      s2, 2
        j       3b
        /* its first test passes, possibly after the spare's fail when
           the lane was busy at its first visit */
4:      bnez    s6, bad_order
        j       3b

        /* neither slot is tested again */
after_both:
        li      t1, SPARE_SLOT
        beq     s4, t1, bad_spare_tested
        li      t1, WORN_SLOT
        beq     s4, t1, bad_worn_tested
        bnez    s5, bad_healthy
        addi    s3, s3, 1
        li      t1, AFTER
        bltu    s3, t1, 3b

        /* ------------------------------------------------------------ the worker stops */
        li      t0, 1
        sd      t0, 8(s10)
        fence
        li      t1, 2
5:      ld      t0, 8(s10)
        bne     t0, t1, 5b
        mv      ra, s9
        li      a0, 0
        ret

/* The entry in s4 to s6 is a FAIL at the fast step, and the next entry the
   failing retest of the same slot and pattern at step 0. */
confirmed_pair:
        mv      s7, ra
        bnez    s6, bad_order
        HE_FIELD t0, a1, HE_STEP_SHIFT, 4
        li      t1, FAST_STEP
        bne     t0, t1, bad_step
        HE_FIELD s11, a1, HE_PATTERN_SHIFT, 8
        call    ring_next
        HE_FIELD t0, a1, HE_SLOT_SHIFT, 3
        bne     t0, s4, bad_order
        HE_FIELD t0, a1, HE_RETEST_SHIFT, 1
        beqz    t0, bad_order
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        beqz    t0, bad_retest
        HE_FIELD t0, a1, HE_STEP_SHIFT, 4
        bnez    t0, bad_retest
        HE_FIELD t0, a1, HE_PATTERN_SHIFT, 8
        bne     t0, s11, bad_retest
        mv      ra, s7
        ret

bad_first_cause:    NK_FAIL 2
bad_causes:         NK_FAIL 3
bad_tile:           NK_FAIL 4
bad_temperature:    NK_FAIL 5
bad_healthy:        NK_FAIL 6
bad_spare_tested:   NK_FAIL 7
bad_order:          NK_FAIL 8
bad_worn_tested:    NK_FAIL 10
bad_step:           NK_FAIL 11
bad_retest:         NK_FAIL 12

/* ==========================================================================
 * Hart 3: vector work on tile 3 until hart 0 asks it to stop, each result
 * stored and read back
 * ========================================================================== */
worker:
1:      ld      t0, 0(s10)
        bne     t0, t2, 1b
        li      s0, NK_SMEM_BASE + TILE * NK_SMEM_TILE_SIZE + WORK_AT
        li      t0, 32
        vsetvli zero, t0, e32, m2, tu, mu
        vid.v   v2
        li      s1, 0
2:      vadd.vx v2, v2, s1
        vmul.vx v4, v2, s1
        vxor.vv v6, v4, v2
        vse32.v v6, (s0)
        ld      t0, 0(s0)
        ld      t1, 64(s0)
        add     s1, s1, t0
        xor     s1, s1, t1
        li      t0, 40
3:      addi    t0, t0, -1
        bnez    t0, 3b
        ld      t0, 8(s10)
        beqz    t0, 2b
        li      t0, 2
        sd      t0, 8(s10)
        li      a0, 0
        ret

        LHM_SAFETY_SUPPORT RING
