/* ==========================================================================
 * lhm_fast_fail.S : a lane that fails only at a fast step is not fenced
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* Run with +wear0=6,1,fast: slot 1 of tile 6 gives a wrong result at every
   test above the nominal clock and a right one at step 0. Every visit of
   that lane therefore logs a FAIL at the fast step and a passing retest at
   step 0, its interval halves after each visit down to IVL_MIN and its
   depth grows, and it is never fenced. Hart 0, the safety partition,
   reads every history entry and checks it against Sections 13.4, 13.5 and
   13.10 of the specification. */

#define WORN_TILE   6
#define WORN_SLOT   1
#define FAST_STEP   8
#define TICK_CYCLES 256
#define IVL_MIN     1
#define IVL_MAX     4
#define DEPTH_MAX   3
#define VISITS      5
#define SLACK       1500
#define RING        (NK_SMEM_BASE + 0x10000)
#define RING_SIZE   64

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_TICK, TICK_CYCLES - 1
        NK_CONFIG NK_CR_LHM_INTERVAL, (IVL_MAX << 8) | IVL_MIN
        NK_CONFIG NK_CR_LHM_DEPTH, DEPTH_MAX << 8
        NK_CONFIG NK_CR_LHM_CLEAN, 15
        NK_CONFIG NK_CR_LHM_STEPS, FAST_STEP
        NK_CONFIG NK_CR_LHM_TILE_EN, 1 << WORN_TILE
        NK_CONFIG NK_CR_LHM_HIST_BASE_LO, RING
        NK_CONFIG NK_CR_LHM_HIST_SIZE, RING_SIZE
        NK_CONFIG NK_CR_LHM_HIST_CTRL, 1
        NK_CONFIG NK_CR_LHM_CTRL, 1
        NK_CONFIG NK_CR_FETCH_EN, 1

/* No fence: the map and slot sets are untouched, the worn lane's record
   holds IVL_MIN, DEPTH_MAX and no clean visit, a healthy lane has counted
   clean visits, and no fence, exhaustion or spare interrupt was raised. */
        NK_LHM_EXPECT NK_CR_LHM_LANE_CFG(WORN_TILE), 0xffffffff, NK_LHM_MAP_IDENTITY, NK_LHM_MAP_IDENTITY
        NK_LHM_EXPECT NK_CR_LHM_LANE_INFO(WORN_TILE, WORN_SLOT), 0xf71f, (DEPTH_MAX << 8) | IVL_MIN, (DEPTH_MAX << 8) | IVL_MIN
        NK_LHM_EXPECT NK_CR_LHM_LANE_INFO(WORN_TILE, 0), 0xf000, 0x1000, 0xe000
        NK_LHM_EXPECT NK_CR_IRQ_STATUS, 0x16, 0, 0
        NK_LHM_EXPECT NK_CR_LHM_HIST_STATUS, 0x10000, 0, 0

/* Register use: s0 fail visits of the worn lane, s1 time of its last FAIL,
   s2 and s3 word 1 and time of the previous entry, s4 pattern index of the
   last FAIL, s5 interval exponent after the last visit, s6 entries read. */

        .text
        .globl  main
main:
        mv      s9, ra
        LHM_SAFETY_START RING, RING_SIZE
        li      s0, 0
        li      s2, 0
        li      s3, 0
        li      s5, IVL_MAX
        li      s6, 0

next_entry:
        call    ring_next
        addi    s6, s6, 1

        /* ------------------------------------------------------------ every entry */
        bltu    a0, s3, bad_time
        HE_FIELD t0, a1, HE_TILE_SHIFT, 4
        li      t1, WORN_TILE
        bne     t0, t1, bad_tile
        HE_FIELD t0, a1, HE_TEMP_SHIFT, 8
        li      t1, TEMP_CODE
        bne     t0, t1, bad_temperature
        srli    t0, a1, HE_DROPPED_SHIFT
        bnez    t0, bad_dropped
        HE_FIELD t0, a1, HE_SLOT_SHIFT, 3
        li      t1, WORN_SLOT
        beq     t0, t1, worn_entry

        /* ------------------------------------------------------------ a healthy lane passes at the fast step */
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_healthy
        HE_FIELD t0, a1, HE_RETEST_SHIFT, 1
        bnez    t0, bad_healthy
        HE_FIELD t0, a1, HE_STEP_SHIFT, 4
        li      t1, FAST_STEP
        bne     t0, t1, bad_healthy
        j       entry_done

worn_entry:
        HE_FIELD t0, a1, HE_RETEST_SHIFT, 1
        bnez    t0, worn_retest

        /* ------------------------------------------------------------ the worn lane fails at the fast step */
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        beqz    t0, bad_worn_pass
        HE_FIELD t0, a1, HE_STEP_SHIFT, 4
        li      t1, FAST_STEP
        bne     t0, t1, bad_worn_step

        /* each visit starts at the pattern after the retested one */
        HE_FIELD t2, a1, HE_PATTERN_SHIFT, 8
        beqz    s0, 2f
        addi    t0, s4, 1
        li      t1, LHM_MAIN_COUNT
        bltu    t0, t1, 1f
        li      t0, 0
1:      bne     t2, t0, bad_pattern
2:      mv      s4, t2

        /* Section 13.4: due when 2^k ticks have passed since the last visit
           ended, so the gap between two FAIL answers is at least
           (2^k - 1) ticks, and the scan and the other lanes' short visits
           add at most SLACK cycles to 2^k ticks. */
        beqz    s0, 4f
        sub     t0, a0, s1
        li      t1, TICK_CYCLES
        sll     t1, t1, s5
        li      t2, TICK_CYCLES
        sub     t2, t1, t2
        bltu    t0, t2, bad_interval_short
        li      t2, SLACK
        add     t1, t1, t2
        bgeu    t0, t1, bad_interval_long
4:      mv      s1, a0
        addi    s0, s0, 1
        /* the interval halves after the fail, down to IVL_MIN */
        li      t0, IVL_MIN
        beq     s5, t0, entry_done
        addi    s5, s5, -1
        j       entry_done

        /* ------------------------------------------------------------ its retest passes at step 0 */
worn_retest:
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_retest
        HE_FIELD t0, a1, HE_STEP_SHIFT, 4
        bnez    t0, bad_retest
        /* right after the FAIL of the same pattern */
        HE_FIELD t0, s2, HE_SLOT_SHIFT, 3
        li      t1, WORN_SLOT
        bne     t0, t1, bad_retest_order
        HE_FIELD t0, s2, HE_FAIL_SHIFT, 1
        beqz    t0, bad_retest_order
        HE_FIELD t0, s2, HE_RETEST_SHIFT, 1
        bnez    t0, bad_retest_order
        HE_FIELD t0, a1, HE_PATTERN_SHIFT, 8
        bne     t0, s4, bad_retest_order

entry_done:
        mv      s2, a1
        mv      s3, a0
        li      t0, VISITS
        bltu    s0, t0, next_entry

        /* ------------------------------------------------------------ the retest of the last visit */
        call    ring_next
        HE_FIELD t0, a1, HE_SLOT_SHIFT, 3
        li      t1, WORN_SLOT
        bne     t0, t1, bad_retest_order
        HE_FIELD t0, a1, HE_RETEST_SHIFT, 1
        beqz    t0, bad_retest_order
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_retest

        mv      ra, s9
        li      a0, 0
        ret

bad_time:           NK_FAIL 1
bad_tile:           NK_FAIL 2
bad_temperature:    NK_FAIL 3
bad_dropped:        NK_FAIL 4
bad_healthy:        NK_FAIL 5
bad_worn_pass:      NK_FAIL 6
bad_worn_step:      NK_FAIL 7
bad_pattern:        NK_FAIL 8
bad_interval_short: NK_FAIL 9
bad_interval_long:  NK_FAIL 10
bad_retest:         NK_FAIL 11
bad_retest_order:   NK_FAIL 12

        LHM_SAFETY_SUPPORT RING
