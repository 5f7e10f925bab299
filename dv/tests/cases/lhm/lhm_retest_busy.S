/* ==========================================================================
 * lhm_retest_busy.S : a retest aborted by vector work, taken when idle
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* Run with +wear0=1,1,every: slot 1 of tile 1 gives a wrong result at
   every step. Hart 1 runs bursts of vector work on tile 1 with idle gaps
   of GAP cycles. A test needs IDLE idle cycles, so at most one test fits
   in a gap: the first test fails at the fast step and its retest, armed
   just after, is aborted when the burst outlasts TIMEOUT. The retest stays
   pending and is taken at the lane's next idle slot ahead of every other
   lane, where it fails again and fences the lane. Hart 0, the safety
   partition, checks that the retest is the entry right after the fail,
   that it came more than TIMEOUT cycles later, and that the FENCED
   interrupt was taken. Hart 1's vector results go through the model
   comparison. */

#define WORN_TILE   1
#define WORN_SLOT   1
#define SPARE_SLOT  4
#define FAST_STEP   10
#define IDLE        200
#define TIMEOUT     250
#define GAP         320
#define BURST       25
#define RING        (NK_SMEM_BASE + 0x10000)
#define RING_SIZE   64
#define SYNC        (NK_SMEM_BASE + 0xf80)
#define STOP        (NK_SMEM_BASE + NK_SMEM_TILE_SIZE + 0xf80)
#define RESULT      (NK_SMEM_BASE + NK_SMEM_TILE_SIZE + 0x4000)

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_TICK, 63
        NK_CONFIG NK_CR_LHM_INTERVAL, 0x0101
        NK_CONFIG NK_CR_LHM_DEPTH, 0
        NK_CONFIG NK_CR_LHM_IDLE, IDLE
        NK_CONFIG NK_CR_LHM_TIMEOUT, TIMEOUT
        NK_CONFIG NK_CR_LHM_STEPS, FAST_STEP
        NK_CONFIG NK_CR_LHM_TILE_EN, 1 << WORN_TILE
        NK_CONFIG NK_CR_LHM_HIST_BASE_LO, RING
        NK_CONFIG NK_CR_LHM_HIST_SIZE, RING_SIZE
        NK_CONFIG NK_CR_LHM_HIST_CTRL, 1
        NK_CONFIG NK_CR_SAFE_ENABLE, NK_IRQ_FENCED | NK_IRQ_EXHAUSTED | NK_IRQ_SPARE_BAD
        NK_CONFIG NK_CR_FETCH_EN, 3
        NK_CONFIG_RUN 1000, NK_CR_LHM_CTRL, 1

/* slot 1 replaced by the spare in logical lane 1, at least one retest
   aborted, and no retest left pending */
#define FENCED_MAP  ((3 << 9) | (2 << 6) | (SPARE_SLOT << 3) | 0)
        NK_LHM_EXPECT NK_CR_LHM_LANE_CFG(WORN_TILE), 0xffffffff, FENCED_MAP | NK_LHM_FENCED(WORN_SLOT), FENCED_MAP | NK_LHM_FENCED(WORN_SLOT)
        NK_LHM_EXPECT NK_CR_LHM_SKIPS, 0xffffffff, 1, 0xffffffff
        NK_LHM_EXPECT NK_CR_LHM_STATUS, 0x10, 0, 0
        NK_LHM_EXPECT NK_CR_IRQ_STATUS, 0x14, 0, 0

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        mv      s8, a0
        li      s7, SYNC
        li      s6, STOP
        bnez    s8, busy
        sd      zero, 0(s7)
        fence
        LHM_SAFETY_START RING, RING_SIZE
        j       safety

/* ==========================================================================
 * Hart 1: bursts of vector work with idle gaps, until hart 0 is done
 * ========================================================================== */
busy:
        sd      zero, 0(s6)
        vsetvli t0, zero, e64, m8, ta, ma
        vid.v   v16
        vadd.vi v8, v16, 3
        li      s5, 0
1:      li      t4, BURST
2:      vadd.vv v8, v8, v16
        vxor.vv v16, v16, v8
        addi    t4, t4, -1
        bnez    t4, 2b

        /* the scalar result waits for the burst, so the gap starts idle */
        vmv.x.s t0, v8
        add     s5, s5, t0
        csrr    t1, mcycle
3:      csrr    t2, mcycle
        sub     t2, t2, t1
        li      t3, GAP
        bltu    t2, t3, 3b
        ld      t0, 0(s6)
        beqz    t0, 1b

        li      t0, RESULT
        vse64.v v8, (t0)
        sd      s5, 512(t0)
        fence
        li      t1, 1
        amoadd.d zero, t1, (s7)
        mv      ra, s9
        li      a0, 0
        ret

/* ==========================================================================
 * Hart 0: the fail, its pending retest, then the interrupt
 * ========================================================================== */
/* Register use: s0 word 1 and s1 time of the fail, s2 its pattern index. */
safety:
4:      call    ring_next
        call    check_common
        /* lanes kept busy by the bursts may be reported untested first */
        HE_FIELD t0, a1, HE_UNTESTED_SHIFT, 1
        bnez    t0, 4b
        HE_FIELD t0, a1, HE_SLOT_SHIFT, 3
        li      t1, WORN_SLOT
        bne     t0, t1, 5f
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        beqz    t0, bad_worn_pass
        HE_FIELD t0, a1, HE_RETEST_SHIFT, 1
        bnez    t0, bad_order
        HE_FIELD t0, a1, HE_STEP_SHIFT, 4
        li      t1, FAST_STEP
        bne     t0, t1, bad_step
        mv      s0, a1
        mv      s1, a0
        HE_FIELD s2, a1, HE_PATTERN_SHIFT, 8
        j       6f
5:      HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_healthy
        j       4b

        /* the very next entry is the retest of the same pattern at step 0 */
6:      call    ring_next
        call    check_common
        HE_FIELD t0, a1, HE_SLOT_SHIFT, 3
        li      t1, WORN_SLOT
        bne     t0, t1, bad_order
        HE_FIELD t0, a1, HE_RETEST_SHIFT, 1
        beqz    t0, bad_order
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        beqz    t0, bad_retest
        HE_FIELD t0, a1, HE_STEP_SHIFT, 4
        bnez    t0, bad_retest
        HE_FIELD t0, a1, HE_PATTERN_SHIFT, 8
        bne     t0, s2, bad_retest

        /* A retest that ran at once answers within TIMEOUT plus one test,
           so a later answer shows that the first retest was aborted. */
        sub     t0, a0, s1
        li      t1, TIMEOUT + 100
        bltu    t0, t1, bad_not_aborted

        /* stop hart 1, wait for it and for the FENCED interrupt */
        li      t0, 1
        sd      t0, 0(s6)
        fence
7:      ld      t0, 0(s7)
        beqz    t0, 7b
        la      s0, lhm_causes
        csrr    s3, mcycle
8:      ld      t0, 0(s0)
        bnez    t0, 9f
        csrr    t1, mcycle
        sub     t1, t1, s3
        li      t2, RING_WAIT
        bltu    t1, t2, 8b
        j       bad_interrupts
9:      li      t1, 1
        bne     t0, t1, bad_interrupts
        ld      t0, 8(s0)
        andi    t0, t0, 0x16
        li      t1, NK_IRQ_FENCED
        bne     t0, t1, bad_cause

        mv      ra, s9
        li      a0, 0
        ret

/* Tile, temperature and dropped count of the entry in a0 and a1. */
check_common:
        HE_FIELD t0, a1, HE_TILE_SHIFT, 4
        li      t1, WORN_TILE
        bne     t0, t1, bad_tile
        HE_FIELD t0, a1, HE_TEMP_SHIFT, 8
        li      t1, TEMP_CODE
        bne     t0, t1, bad_temperature
        srli    t0, a1, HE_DROPPED_SHIFT
        bnez    t0, bad_dropped
        ret

bad_interrupts:     NK_FAIL 1
bad_cause:          NK_FAIL 2
bad_worn_pass:      NK_FAIL 3
bad_order:          NK_FAIL 4
bad_step:           NK_FAIL 5
bad_healthy:        NK_FAIL 6
bad_retest:         NK_FAIL 7
bad_not_aborted:    NK_FAIL 8
bad_tile:           NK_FAIL 9
bad_temperature:    NK_FAIL 10
bad_dropped:        NK_FAIL 11

        LHM_SAFETY_SUPPORT RING
