/* ==========================================================================
 * lhm_reload.S : the pattern repository replaced while the monitor runs
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"
#include "reload.inc"

/* The five lanes of tile 0 are tested back to back, one pattern per visit,
   with the main set of LHM_MAIN_COUNT patterns. RELOAD_AT cycles after the
   harts start, the testbench writes PAT_COUNT zero, the reload set over
   the first words and PAT_COUNT again (Section 13.3 of the
   specification). Hart 0 reads the history: pattern indices of the main
   set above the reload set's count appear before the reload and never
   after it, and at least AFTER entries follow the last of them. Run with
   +lhm_refusals, so that the testbench also checks the refused writes of
   Section 13.2 at the end. */

#define RING        (NK_SMEM_BASE + 0x10000)
#define RING_SIZE   32
#define RELOAD_AT   6000
#define ENTRIES     400
#define AFTER       100

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_TICK, 0
        NK_CONFIG NK_CR_LHM_INTERVAL, 0
        NK_CONFIG NK_CR_LHM_DEPTH, 0
        NK_CONFIG NK_CR_LHM_STEPS, 4
        NK_CONFIG NK_CR_LHM_TILE_EN, 1
        NK_CONFIG NK_CR_LHM_HIST_BASE_LO, RING
        NK_CONFIG NK_CR_LHM_HIST_SIZE, RING_SIZE
        NK_CONFIG NK_CR_LHM_HIST_CTRL, 1
        NK_CONFIG NK_CR_LHM_CTRL, 1
        NK_CONFIG NK_CR_FETCH_EN, 1
        LHM_RELOAD_RELOAD RELOAD_AT

/* the reload set over the first words, nine words of the main set after it kept */
        NK_LHM_EXPECT NK_CR_LHM_PAT_COUNT, 0xff, LHM_RELOAD_COUNT, LHM_RELOAD_COUNT
        .set    word, 0
        .rept   LHM_RELOAD_WORDS
        LHM_RELOAD_EXPECT_WORD word
        .set    word, word + 1
        .endr
        .rept   9
        LHM_MAIN_EXPECT_WORD word
        .set    word, word + 1
        .endr
        NK_LHM_EXPECT NK_CR_LHM_HIST_STATUS, 0x10000, 0, 0

        .if LHM_RELOAD_WORDS + 9 > LHM_MAIN_WORDS
        .error "lhm_reload.S needs nine main set words after the reload set"
        .endif
        .if LHM_RELOAD_COUNT >= LHM_MAIN_COUNT
        .error "lhm_reload.S needs a reload set smaller than the main set"
        .endif

/* Register use: s0 entries read, s1 position of the last main-only index
   (-1 before any), s3 time of the previous entry. */

        .text
        .globl  main
main:
        mv      s9, ra
        LHM_SAFETY_START RING, RING_SIZE
        li      s0, 0
        li      s1, -1
        li      s3, 0
1:      call    ring_next
        bltu    a0, s3, bad_time
        mv      s3, a0
        HE_FIELD t0, a1, HE_TILE_SHIFT, 4
        bnez    t0, bad_tile
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_fail
        HE_FIELD t0, a1, HE_STEP_SHIFT, 4
        li      t1, 4
        bne     t0, t1, bad_step
        HE_FIELD t0, a1, HE_PATTERN_SHIFT, 8
        li      t1, LHM_MAIN_COUNT
        bgeu    t0, t1, bad_pattern
        li      t1, LHM_RELOAD_COUNT
        bltu    t0, t1, 2f
        mv      s1, s0
2:      addi    s0, s0, 1
        li      t0, ENTRIES
        bltu    s0, t0, 1b

        li      t0, -1
        beq     s1, t0, bad_no_main
        sub     t0, s0, s1
        li      t1, AFTER
        bltu    t0, t1, bad_no_reload
        mv      ra, s9
        li      a0, 0
        ret

bad_time:           NK_FAIL 1
bad_tile:           NK_FAIL 2
bad_fail:           NK_FAIL 3
bad_step:           NK_FAIL 4
bad_pattern:        NK_FAIL 5
bad_no_main:        NK_FAIL 6
bad_no_reload:      NK_FAIL 7

        LHM_SAFETY_SUPPORT RING
