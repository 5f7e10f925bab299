/* ==========================================================================
 * lhm_untested.S : lanes kept busy until they are reported untested
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* Hart 1 keeps the vector unit of tile 1 busy without a gap of IDLE
   cycles, so every visit of the four mapped slots is aborted after
   TIMEOUT cycles. After UNTESTED such visits in a row a slot is reported
   untested with one history entry and its bit in UT_LANES, and it is not
   reported again while the bit is set. The spare is never busy and keeps
   passing. CLEAR_AT cycles after the monitor starts the testbench clears
   the bit of slot 1, which is then reported once more. Hart 0, the safety
   partition, reads the history: four reports of slots 0 to 3 in any
   order, then the second report of slot 1. The untested interrupt is not
   enabled, so no interrupt is taken. */

#define BUSY_TILE   1
#define IDLE        16
#define TIMEOUT     100
#define UNTESTED    2
#define CLEAR_AT    8000
#define RING        (NK_SMEM_BASE + 0x10000)
#define RING_SIZE   64
#define SYNC        (NK_SMEM_BASE + 0xf80)
#define STOP        (NK_SMEM_BASE + NK_SMEM_TILE_SIZE + 0xf80)
#define RESULT      (NK_SMEM_BASE + NK_SMEM_TILE_SIZE + 0x4000)

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_TICK, 15
        NK_CONFIG NK_CR_LHM_INTERVAL, 0x0101
        NK_CONFIG NK_CR_LHM_DEPTH, 0
        NK_CONFIG NK_CR_LHM_IDLE, IDLE
        NK_CONFIG NK_CR_LHM_TIMEOUT, TIMEOUT
        NK_CONFIG NK_CR_LHM_UNTESTED, UNTESTED
        NK_CONFIG NK_CR_LHM_TILE_EN, 1 << BUSY_TILE
        NK_CONFIG NK_CR_LHM_HIST_BASE_LO, RING
        NK_CONFIG NK_CR_LHM_HIST_SIZE, RING_SIZE
        NK_CONFIG NK_CR_LHM_HIST_CTRL, 1
        NK_CONFIG NK_CR_SAFE_ENABLE, NK_IRQ_FENCED | NK_IRQ_EXHAUSTED | NK_IRQ_SPARE_BAD
        NK_CONFIG NK_CR_FETCH_EN, 3
        NK_CONFIG_RUN 500, NK_CR_LHM_CTRL, 1
        NK_CONFIG_RUN CLEAR_AT, NK_CR_LHM_UT_LANES(0), 1 << (8 * BUSY_TILE + 1)

/* slots 0 to 3 of tile 1 reported and not cleared since, no interrupt
   raised and none pending, the map untouched */
        NK_LHM_EXPECT NK_CR_LHM_UT_LANES(0), 0x1f << (8 * BUSY_TILE), 0xf << (8 * BUSY_TILE), 0xf << (8 * BUSY_TILE)
        NK_LHM_EXPECT NK_CR_LHM_STATUS, 0x18, 0, 0
        NK_LHM_EXPECT NK_CR_IRQ_STATUS, 0x16, 0, 0
        NK_LHM_EXPECT NK_CR_LHM_LANE_CFG(BUSY_TILE), 0xffffffff, NK_LHM_MAP_IDENTITY, NK_LHM_MAP_IDENTITY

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
 * Hart 1: vector work back to back until hart 0 is done
 * ========================================================================== */
/* Each round queues sixteen cycles of work per instruction, far longer than
   the flag load, so the lanes never see IDLE idle cycles. */
busy:
        sd      zero, 0(s6)
        vsetvli t0, zero, e64, m8, ta, ma
        vid.v   v16
        vadd.vi v8, v16, 5
1:      vadd.vv v8, v8, v16
        vxor.vv v16, v16, v8
        vadd.vv v8, v8, v16
        vxor.vv v16, v16, v8
        vadd.vv v8, v8, v16
        vxor.vv v16, v16, v8
        vadd.vv v8, v8, v16
        vxor.vv v16, v16, v8
        ld      t0, 0(s6)
        beqz    t0, 1b

        li      t0, RESULT
        vse64.v v8, (t0)
        addi    t0, t0, 512
        vse64.v v16, (t0)
        fence
        li      t1, 1
        amoadd.d zero, t1, (s7)
        mv      ra, s9
        li      a0, 0
        ret

/* ==========================================================================
 * Hart 0: the untested reports in the history
 * ========================================================================== */
/* Register use: s0 slots reported once, s1 reports read. */
safety:
        li      s0, 0
        li      s1, 0
1:      call    ring_next
        HE_FIELD t0, a1, HE_TILE_SHIFT, 4
        li      t1, BUSY_TILE
        bne     t0, t1, bad_tile
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_fail
        HE_FIELD t0, a1, HE_RETEST_SHIFT, 1
        bnez    t0, bad_fail
        HE_FIELD t2, a1, HE_SLOT_SHIFT, 3
        HE_FIELD t0, a1, HE_UNTESTED_SHIFT, 1
        beqz    t0, 3f

        /* a report: never the spare, once per slot before the clear */
        li      t1, 4
        beq     t2, t1, bad_spare
        addi    s1, s1, 1
        li      t1, 5
        beq     s1, t1, 2f
        li      t1, 1
        sll     t1, t1, t2
        and     t0, s0, t1
        bnez    t0, bad_twice
        or      s0, s0, t1
        j       1b

        /* the fifth report is slot 1 again, after the clear */
2:      li      t1, 0xf
        bne     s0, t1, bad_twice
        li      t1, 1
        bne     t2, t1, bad_after_clear
        j       4f

        /* a pass can come only from the spare */
3:      li      t1, 4
        bne     t2, t1, bad_busy_tested
        j       1b

4:      li      t0, 1
        sd      t0, 0(s6)
        fence
5:      ld      t0, 0(s7)
        beqz    t0, 5b
        la      t0, lhm_causes
        ld      t0, 0(t0)
        bnez    t0, bad_interrupt
        mv      ra, s9
        li      a0, 0
        ret

bad_tile:           NK_FAIL 1
bad_fail:           NK_FAIL 2
bad_spare:          NK_FAIL 3
bad_twice:          NK_FAIL 4
bad_after_clear:    NK_FAIL 5
bad_busy_tested:    NK_FAIL 6
bad_interrupt:      NK_FAIL 7

        LHM_SAFETY_SUPPORT RING
