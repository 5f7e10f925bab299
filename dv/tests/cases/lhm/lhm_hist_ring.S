/* ==========================================================================
 * lhm_hist_ring.S : history drain through a small ring, with overflow
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* Every lane of the cluster is due at every cycle, with four patterns per
   visit and the two steps 3 and 9 taken in turn. The ring holds eight
   entries, and hart 0 leaves it full for HOLD cycles, so the drain stops,
   the 256-entry table fills and passes are dropped. Hart 0 then reads
   ENTRIES entries through the wrapping ring and checks them against
   Sections 13.4, 13.5 and 13.10 of the specification: where no pass was
   dropped before an entry, it belongs to the same visit as the entry
   before it (same lane and step) or to the next lane in scan order at the
   other step. */

#define RING        (NK_SMEM_BASE + 0x10000)
#define RING_SIZE   8
#define STEP_A      3
#define STEP_B      9
#define HOLD        12000
#define ENTRIES     400

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_TICK, 0
        NK_CONFIG NK_CR_LHM_INTERVAL, 0
        NK_CONFIG NK_CR_LHM_DEPTH, 0x0202
        NK_CONFIG NK_CR_LHM_STEPS, (1 << 16) | (STEP_B << 4) | STEP_A
        NK_CONFIG NK_CR_LHM_TILE_EN, 0xffff
        NK_CONFIG NK_CR_LHM_HIST_BASE_LO, RING
        NK_CONFIG NK_CR_LHM_HIST_SIZE, RING_SIZE
        NK_CONFIG NK_CR_LHM_HIST_CTRL, 1
        NK_CONFIG NK_CR_LHM_CTRL, 1
        NK_CONFIG NK_CR_FETCH_EN, 1

        NK_LHM_EXPECT NK_CR_LHM_HIST_DROP, 0xffffffff, 1, 0xffffffff
        NK_LHM_EXPECT NK_CR_LHM_HIST_STATUS, 0x10000, 0, 0
        NK_LHM_EXPECT NK_CR_IRQ_STATUS, 0x16, 0, 0

/* Register use: s0 entries left, s1 passes dropped in all entries, s2 and
   s3 word 1 and time of the previous entry. */

        .text
        .globl  main
main:
        mv      s9, ra
        LHM_SAFETY_START RING, RING_SIZE
        csrr    t0, mcycle
        li      t1, HOLD
        add     t0, t0, t1
1:      csrr    t1, mcycle
        bltu    t1, t0, 1b

        li      s0, ENTRIES
        li      s1, 0
        li      s2, -1
        li      s3, 0
next_entry:
        call    ring_next

        /* ------------------------------------------------------------ fields */
        bltu    a0, s3, bad_time
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_fail
        HE_FIELD t0, a1, HE_RETEST_SHIFT, 1
        bnez    t0, bad_fail
        HE_FIELD t0, a1, HE_TEMP_SHIFT, 8
        li      t1, TEMP_CODE
        bne     t0, t1, bad_temperature
        HE_FIELD t0, a1, HE_SLOT_SHIFT, 3
        li      t1, 5
        bgeu    t0, t1, bad_slot
        HE_FIELD t0, a1, HE_PATTERN_SHIFT, 8
        li      t1, LHM_MAIN_COUNT
        bgeu    t0, t1, bad_pattern
        HE_FIELD t3, a1, HE_STEP_SHIFT, 4
        li      t1, STEP_A
        beq     t3, t1, 2f
        li      t1, STEP_B
        bne     t3, t1, bad_step
2:      srli    t4, a1, HE_DROPPED_SHIFT
        add     s1, s1, t4
        bnez    t4, entry_done
        li      t0, -1
        beq     s2, t0, entry_done

        /* ------------------------------------------------------------ nothing dropped since the previous entry */
        andi    t5, a1, 0x7f
        andi    t6, s2, 0x7f
        HE_FIELD t0, s2, HE_STEP_SHIFT, 4
        bne     t5, t6, 3f
        bne     t3, t0, bad_same_visit
        j       entry_done
3:      beq     t3, t0, bad_step_order
        /* the lane after the previous one: slot + 1, or slot 0 of the next tile */
        HE_FIELD t1, s2, HE_TILE_SHIFT, 4
        HE_FIELD t2, s2, HE_SLOT_SHIFT, 3
        addi    t2, t2, 1
        li      t0, 5
        bltu    t2, t0, 4f
        li      t2, 0
        addi    t1, t1, 1
        andi    t1, t1, 15
4:      slli    t2, t2, HE_SLOT_SHIFT
        or      t1, t1, t2
        bne     t5, t1, bad_lane_order

entry_done:
        mv      s2, a1
        mv      s3, a0
        addi    s0, s0, -1
        bnez    s0, next_entry

        /* the table overflowed while the ring was full */
        beqz    s1, bad_no_drop
        mv      ra, s9
        li      a0, 0
        ret

bad_time:           NK_FAIL 1
bad_fail:           NK_FAIL 2
bad_temperature:    NK_FAIL 3
bad_slot:           NK_FAIL 4
bad_pattern:        NK_FAIL 5
bad_step:           NK_FAIL 6
bad_same_visit:     NK_FAIL 7
bad_step_order:     NK_FAIL 8
bad_lane_order:     NK_FAIL 9
bad_no_drop:        NK_FAIL 10

        LHM_SAFETY_SUPPORT RING
