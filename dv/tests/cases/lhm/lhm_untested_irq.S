/* ==========================================================================
 * lhm_untested_irq.S : untested lanes raising the UNTESTED interrupt
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* The setup of lhm_untested, with UT_IE set and UNTESTED enabled for the
   safety partition and for irq_o. Hart 1 keeps the vector unit of tile 1
   busy, so slots 0 to 3 are reported untested one after another, and slot 1
   once more after the testbench clears its UT_LANES bit, while UT_IRQ stays
   set for the other three. Every report sets UNTESTED, and the handler of
   hart 0 logs each cause and clears it through SAFE_CLEAR. Reports that
   arrive before the handler has cleared the bit share one interrupt, so
   between two and five interrupts are taken, each with UNTESTED and no
   other enabled source (HIST, which is not enabled, may be logged beside
   it), and irq_o rises as often. At the end UNTESTED is clear and irq_o is
   low. */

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
#define CLEAR_WAIT  4000
#define IRQ_RISES   0x10000
#define IRQ_LEVEL   0x10004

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
        NK_CONFIG NK_CR_SAFE_ENABLE, NK_IRQ_FENCED | NK_IRQ_EXHAUSTED | NK_IRQ_SPARE_BAD | NK_IRQ_UNTESTED
        NK_CONFIG NK_CR_IRQ_ENABLE, NK_IRQ_UNTESTED
        NK_CONFIG NK_CR_FETCH_EN, 3
        NK_CONFIG_RUN 500, NK_CR_LHM_CTRL, 3
        NK_CONFIG_RUN CLEAR_AT, NK_CR_LHM_UT_LANES(0), 1 << (8 * BUSY_TILE + 1)

/* slots 0 to 3 reported, UT_IRQ set, UNTESTED taken and cleared, irq_o
   raised two to five times and low at the end, the map untouched */
        NK_LHM_EXPECT NK_CR_LHM_UT_LANES(0), 0x1f << (8 * BUSY_TILE), 0xf << (8 * BUSY_TILE), 0xf << (8 * BUSY_TILE)
        NK_LHM_EXPECT NK_CR_LHM_STATUS, 0x18, 0x8, 0x8
        NK_LHM_EXPECT NK_CR_IRQ_STATUS, 0x36, 0, 0
        NK_LHM_EXPECT IRQ_RISES, 0xffffffff, 2, 5
        NK_LHM_EXPECT IRQ_LEVEL, 0xffffffff, 0, 0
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
 * Hart 0: five reports in the history, then the interrupts taken
 * ========================================================================== */
/* Register use: s1 reports read. */
safety:
        li      s1, 0
1:      call    ring_next
        HE_FIELD t0, a1, HE_TILE_SHIFT, 4
        li      t1, BUSY_TILE
        bne     t0, t1, bad_tile
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_fail
        HE_FIELD t0, a1, HE_UNTESTED_SHIFT, 1
        beqz    t0, 1b
        addi    s1, s1, 1
        li      t1, 5
        bltu    s1, t1, 1b

        /* the handler has cleared the last UNTESTED once SAFE_CAUSE reads
           zero */
        li      t2, NK_CTRL_BASE + NK_HR_SAFE_CAUSE_OFFSET
        csrr    t3, mcycle
2:      lw      t0, 0(t2)
        andi    t0, t0, NK_IRQ_UNTESTED
        beqz    t0, 3f
        csrr    t1, mcycle
        sub     t1, t1, t3
        li      t4, CLEAR_WAIT
        bltu    t1, t4, 2b
        j       bad_not_cleared

        /* two to five interrupts, each with UNTESTED and no other enabled
           source */
3:      la      t0, lhm_causes
        ld      t1, 0(t0)
        li      t2, 2
        bltu    t1, t2, bad_count
        li      t2, 5
        bltu    t2, t1, bad_count
4:      addi    t0, t0, 8
        ld      t3, 0(t0)
        andi    t3, t3, NK_IRQ_FENCED | NK_IRQ_EXHAUSTED | NK_IRQ_SPARE_BAD | NK_IRQ_UNTESTED
        li      t2, NK_IRQ_UNTESTED
        bne     t3, t2, bad_cause
        addi    t1, t1, -1
        bnez    t1, 4b

        li      t0, 1
        sd      t0, 0(s6)
        fence
5:      ld      t0, 0(s7)
        beqz    t0, 5b
        mv      ra, s9
        li      a0, 0
        ret

bad_tile:           NK_FAIL 1
bad_fail:           NK_FAIL 2
bad_not_cleared:    NK_FAIL 3
bad_count:          NK_FAIL 4
bad_cause:          NK_FAIL 5

        LHM_SAFETY_SUPPORT RING
