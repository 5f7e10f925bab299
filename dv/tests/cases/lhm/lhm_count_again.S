/* ==========================================================================
 * lhm_count_again.S : the image count written twice during its check
 * ========================================================================== */
#include "nk_lhm_test.h"
#include "main.inc"

/* PAT_COUNT is written with the image's count twice, the second time while
   the first check runs. The restarted check passes, so REPO_STATUS ends
   with OK, and the visits of tile 0's lanes start. Hart 0 reads ENTRIES
   history entries, each a pass of tile 0. */

#define LR_VISITS   0x802c
#define RING        (NK_SMEM_BASE + 0x10000)
#define RING_SIZE   32
#define ENTRIES     20

        LHM_MAIN_LOAD
        NK_CONFIG NK_CR_LHM_TICK, 0
        NK_CONFIG NK_CR_LHM_INTERVAL, 0
        NK_CONFIG NK_CR_LHM_DEPTH, 0
        NK_CONFIG NK_CR_LHM_TILE_EN, 1
        NK_CONFIG NK_CR_LHM_HIST_BASE_LO, RING
        NK_CONFIG NK_CR_LHM_HIST_SIZE, RING_SIZE
        NK_CONFIG NK_CR_LHM_HIST_CTRL, 1
        NK_CONFIG NK_CR_LHM_CTRL, 1
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_LHM_PAT_COUNT, LHM_MAIN_COUNT
        NK_CONFIG NK_CR_FETCH_EN, 1

        NK_LHM_EXPECT NK_CR_LHM_REPO_STATUS, 0xffffffff, 0x2, 0x2
        NK_LHM_EXPECT LR_VISITS, 0xffffffff, ENTRIES, 0xffffffff

        .if LHM_MAIN_COUNT < 100
        .error "lhm_count_again.S needs an image of at least 100 patterns"
        .endif

        .text
        .globl  main
main:
        mv      s9, ra
        LHM_SAFETY_START RING, RING_SIZE
        li      s0, 0
1:      call    ring_next
        HE_FIELD t0, a1, HE_TILE_SHIFT, 4
        bnez    t0, bad_entry
        HE_FIELD t0, a1, HE_FAIL_SHIFT, 1
        bnez    t0, bad_entry
        HE_FIELD t0, a1, HE_UNTESTED_SHIFT, 1
        bnez    t0, bad_entry
        addi    s0, s0, 1
        li      t1, ENTRIES
        bltu    s0, t1, 1b
        mv      ra, s9
        li      a0, 0
        ret

bad_entry:          NK_FAIL 1

        LHM_SAFETY_SUPPORT RING
