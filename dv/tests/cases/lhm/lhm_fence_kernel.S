/* ==========================================================================
 * lhm_fence_kernel.S : a lane fenced while four tiles run a chained kernel
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* Run with +wear0=1,2,every: slot 2 of tile 1 fails its test at every
   step. Harts 0 to 3 each filter int16 samples in their own tile memory
   (vle16.v chained into vwmacc.vx at LMUL 4, accumulator at LMUL 8) while
   the monitor, started once the kernels run, tests tile 1. The confirmed
   fail fences slot 2: nk_vseq drains, the slice is copied to the spare
   (slot 4), the map switches and the kernel goes on. Every output is read
   back, so the retire comparison checks it against the model. Hart 0, the
   safety partition, takes the FENCED interrupt, clears it, and checks the
   history entries of the fence. */

#define WORN_TILE   1
#define WORN_SLOT   2
#define SPARE_SLOT  4
#define FAST_STEP   12
#define HARTS       4
#define TAPS        8
#define BLOCK       128
#define BLOCKS      48
#define GAP         24
#define RING        (NK_SMEM_BASE + 0x10000)
#define RING_SIZE   64
#define AFTER_FENCE 8

/* tile memory of each hart */
#define PROGRESS_AT 0x0f00
#define INPUT_AT    0x1000
#define OUTPUT_AT   0x8000
#define SYNC        (NK_SMEM_BASE + 0xf80)
#define READY       0x1a5e5afe0f1e1dad

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_TICK, 63
        NK_CONFIG NK_CR_LHM_INTERVAL, 0x0303
        NK_CONFIG NK_CR_LHM_DEPTH, 0
        NK_CONFIG NK_CR_LHM_IDLE, 2
        NK_CONFIG NK_CR_LHM_TIMEOUT, 0x100
        NK_CONFIG NK_CR_LHM_STEPS, FAST_STEP
        NK_CONFIG NK_CR_LHM_TILE_EN, 1 << WORN_TILE
        NK_CONFIG NK_CR_LHM_HIST_BASE_LO, RING
        NK_CONFIG NK_CR_LHM_HIST_SIZE, RING_SIZE
        NK_CONFIG NK_CR_LHM_HIST_CTRL, 1
        NK_CONFIG NK_CR_SAFE_ENABLE, NK_IRQ_FENCED | NK_IRQ_EXHAUSTED | NK_IRQ_SPARE_BAD
        NK_CONFIG NK_CR_FETCH_EN, (1 << HARTS) - 1
/* the monitor starts once the kernels run */
        NK_CONFIG_RUN 1500, NK_CR_LHM_CTRL, 1

/* slot 2 replaced by the spare in logical lane 2, and slot 2 fenced */
#define FENCED_MAP  ((3 << 9) | (SPARE_SLOT << 6) | (1 << 3) | 0)
        NK_LHM_EXPECT NK_CR_LHM_LANE_CFG(WORN_TILE), 0xffffffff, FENCED_MAP | NK_LHM_FENCED(WORN_SLOT), FENCED_MAP | NK_LHM_FENCED(WORN_SLOT)
        NK_LHM_EXPECT NK_CR_LHM_LANE_CFG(0), 0xffffffff, NK_LHM_MAP_IDENTITY, NK_LHM_MAP_IDENTITY
        NK_LHM_EXPECT NK_CR_IRQ_STATUS, 0x16, 0, 0

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        mv      s8, a0
        li      t2, READY
        li      t3, SYNC
        bnez    s8, 1f
        LHM_SAFETY_START RING, RING_SIZE
        /* the handler logs hart 1's progress at the interrupt */
        la      t0, lhm_progress
        li      t1, NK_SMEM_BASE + WORN_TILE * NK_SMEM_TILE_SIZE + PROGRESS_AT
        sd      t1, 0(t0)
        /* tile memory starts undefined, so hart 0 clears the counter first */
        li      t3, SYNC
        sd      zero, 0(t3)
        fence
        sd      t2, 8(t3)
1:      ld      t1, 8(t3)
        bne     t1, t2, 1b
        call    kernel

        /* ------------------------------------------------------------ every output through the retire comparison */
        li      t3, BLOCK * BLOCKS / 4
        li      t0, 0
2:      ld      t1, 0(s2)
        add     t0, t0, t1
        addi    s2, s2, 8
        addi    t3, t3, -1
        bnez    t3, 2b
        la      t1, checksums
        slli    t2, s8, 3
        add     t1, t1, t2
        sd      t0, 0(t1)
        fence
        li      t0, SYNC
        li      t1, 1
        amoadd.d zero, t1, (t0)
        beqz    s8, safety
        mv      ra, s9
        li      a0, 0
        ret

/* ==========================================================================
 * Hart 0 after its kernel: the interrupt and the history of the fence
 * ========================================================================== */
safety:
        li      t0, SYNC
        li      t2, HARTS
3:      ld      t1, 0(t0)
        bne     t1, t2, 3b

        /* exactly one interrupt, FENCED, while hart 1's kernel ran */
        la      s0, lhm_causes
        ld      t0, 0(s0)
        li      t1, 1
        bne     t0, t1, bad_interrupts
        ld      t0, 8(s0)
        andi    t0, t0, 0x16
        li      t1, NK_IRQ_FENCED
        bne     t0, t1, bad_cause
        ld      t0, 136(s0)
        beqz    t0, bad_progress
        li      t1, BLOCKS
        bgeu    t0, t1, bad_progress

        /* the FAIL at the fast step, then the confirming retest at step 0 */
4:      call    ring_next
        call    check_common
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
        j       6f
5:      HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_healthy
        j       4b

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

        /* the fenced slot has left the schedule; the others pass */
        li      s1, AFTER_FENCE
7:      call    ring_next
        call    check_common
        HE_FIELD t0, a1, HE_SLOT_SHIFT, 3
        li      t1, WORN_SLOT
        beq     t0, t1, bad_fenced_tested
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_healthy
        addi    s1, s1, -1
        bnez    s1, 7b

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
bad_progress:       NK_FAIL 3
bad_worn_pass:      NK_FAIL 4
bad_order:          NK_FAIL 5
bad_step:           NK_FAIL 6
bad_healthy:        NK_FAIL 7
bad_retest:         NK_FAIL 8
bad_fenced_tested:  NK_FAIL 9
bad_tile:           NK_FAIL 10
bad_temperature:    NK_FAIL 11
bad_dropped:        NK_FAIL 12

/* ==========================================================================
 * The kernel: BLOCKS blocks of BLOCK outputs of a TAPS-tap filter, with a
 * short scalar gap after each block in which the lanes are idle. Returns
 * with s2 at the first output.
 * ========================================================================== */
kernel:
        slli    s0, s8, 17
        li      t0, NK_SMEM_BASE
        add     s0, s0, t0

        /* ------------------------------------------------------------ samples */
        li      t0, BLOCK
        vsetvli zero, t0, e16, m4, tu, mu
        li      t3, BLOCK * BLOCKS + TAPS
        slli    t4, s8, 8
        li      t5, 0x9e37
        li      a3, INPUT_AT
        add     a3, a3, s0
1:      vid.v   v8
        vadd.vx v8, v8, t4
        vmul.vx v8, v8, t5
        vsra.vi v8, v8, 4
        vse16.v v8, (a3)
        addi    t4, t4, BLOCK
        addi    a3, a3, 2 * BLOCK
        addi    t3, t3, -BLOCK
        bgtz    t3, 1b

        /* ------------------------------------------------------------ blocks */
        li      s1, INPUT_AT
        add     s1, s1, s0
        li      s2, OUTPUT_AT
        add     s2, s2, s0
        la      s3, taps
        li      s4, 0
2:      lh      t1, 0(s3)
        vle16.v v0, (s1)
        vwmul.vx v16, v0, t1
        .irp    k, 1, 2, 3, 4, 5, 6, 7
        lh      t1, 2 * \k(s3)
        addi    t2, s1, 2 * \k
        .if     \k % 2
        vle16.v v4, (t2)
        vwmacc.vx v16, t1, v4
        .else
        vle16.v v0, (t2)
        vwmacc.vx v16, t1, v0
        .endif
        .endr
        vnsra.wi v8, v16, 6
        li      t0, BLOCK * 2
        mul     t0, t0, s4
        add     t0, t0, s2
        vse16.v v8, (t0)
        addi    s1, s1, 2 * BLOCK
        addi    s4, s4, 1
        li      t0, PROGRESS_AT
        add     t0, t0, s0
        sd      s4, 0(t0)
        li      t0, GAP
3:      addi    t0, t0, -1
        bnez    t0, 3b
        li      t0, BLOCKS
        bltu    s4, t0, 2b
        ret

        .section .rodata
        .balign 8
taps:
        .half   3, -7, 12, 25, 25, 12, -7, 3

        .data
        .balign 64
checksums:
        .zero   8 * HARTS

        LHM_SAFETY_SUPPORT RING
