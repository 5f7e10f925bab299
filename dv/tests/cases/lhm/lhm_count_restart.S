/* ==========================================================================
 * lhm_count_restart.S : a PAT_COUNT write during the image check
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* PAT_COUNT is written with the image's count and, while that check runs
   (two cycles per pattern, Section 13.3 of the specification), once more
   with one less. The second write restarts the check against the new
   count, which pattern 0 already contradicts, so REPO_STATUS ends with
   MISMATCH at pattern 0 and word 0. A check that ran on from where it was
   would report a later pattern or OK. TEST_EN is set throughout, and no
   visit starts, because OK is never set. */

#define LR_VISITS   0x802c
#define RUN_CYCLES  3000

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_TICK, 0
        NK_CONFIG NK_CR_LHM_INTERVAL, 0
        NK_CONFIG NK_CR_LHM_TILE_EN, 1
        NK_CONFIG NK_CR_LHM_CTRL, 1
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT - 1
        NK_CONFIG NK_CR_FETCH_EN, 1

        NK_LHM_EXPECT NK_CR_LHM_PAT_COUNT, 0xff, LHM_MAIN_COUNT - 1, LHM_MAIN_COUNT - 1
        NK_LHM_EXPECT NK_CR_LHM_REPO_STATUS, 0xffffffff, 0x4, 0x4
        NK_LHM_EXPECT LR_VISITS, 0xffffffff, 0, 0

/* The second write is taken within about a hundred cycles of the first
   (Section 13.2), which needs an image of more patterns than that to fall
   inside the first check. */
        .if LHM_MAIN_COUNT < 100
        .error "lhm_count_restart.S needs an image of at least 100 patterns"
        .endif

        .text
        .globl  main
main:
        csrr    t0, mcycle
        li      t2, RUN_CYCLES
1:      csrr    t1, mcycle
        sub     t1, t1, t0
        bltu    t1, t2, 1b
        li      a0, 0
        ret
