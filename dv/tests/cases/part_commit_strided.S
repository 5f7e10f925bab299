/* ==========================================================================
 * part_commit_strided.S : a commit behind a long strided DRAM load
 * ========================================================================== */
#include "nk_test.h"

/* Tiles 6 and 7 form partition 2, with AXI_QUOTA 1 and its buckets
   disabled. At mcycle START hart 6 runs one strided load of 512 byte
   elements from DRAM, each in its own 64-byte block, so the 512 reads reach
   DRAM one after another. The testbench writes COMMIT for partition 2 while
   the load is in flight, and the commit waits until the last element has
   been answered (Section 11.4 of the specification). Hart 7 stores to its
   own tile memory until LOOP_END and keeps its longest gap between two
   stores, which spans the hold. The DRAM model answers every burst 40 to
   60 cycles after its address handshake (cluster_plusargs.txt), so:

   - the load takes at least 512 x 40 cycles, one round trip after another
     under the quota;
   - the hold starts after the load has started and ends after it has
     completed;
   - the hold stays within the bound of Section 11.4 for 512 elements,
     512 x (60 + 16) + 2,000 cycles, plus 500 cycles for refetching the
     loop from DRAM after the icache_inv pulse.

   The standalone model counts instructions in mcycle and makes no commit,
   so a load shorter than 512 cycles marks a model run, where only the
   bound is checked. */

#define CR_PART(p)        (0x1100 + 0x100 * (p))
#define CR_ACTIVE(offset) ((offset) + 0x1000)
#define CR_STATUS         0x0004
#define CR_COMMIT_STATUS  0x100c
#define PR_WEIGHT         0x80
#define PR_AXI_QUOTA      0x94

#define HART_LOAD         6
#define HART_STORE        7
#define ELEMENTS          512
#define STRIDE            64
#define MIN_TRIP          40
#define MAX_TRIP          60
#define TRIP_ALLOWANCE    16
#define COMMIT_FIXED      2000
#define REFETCH           500
#define HOLD_LIMIT        (ELEMENTS * (MAX_TRIP + TRIP_ALLOWANCE) + COMMIT_FIXED + REFETCH)
#define LOAD_MIN          (ELEMENTS * MIN_TRIP)
#define MODEL_LOAD        512
#define START             5000
#define LOOP_END          52000
#define WAIT_LIMIT        70000

/* ------------------------------------------------------------ start-up table */
        NK_CONFIG CR_PART(2) + 0x0, 0
        NK_CONFIG CR_PART(2) + 0x4, 0xfffffff
        NK_CONFIG CR_PART(2) + 0x8, 7
        NK_CONFIG CR_PART(2) + PR_AXI_QUOTA, 1
        NK_CONFIG NK_CR_TILE_PART, (2 << (2 * HART_LOAD)) | (2 << (2 * HART_STORE))
        NK_CONFIG NK_CR_COMMIT, 0x5
        NK_CONFIG NK_CR_FETCH_EN, (1 << 0) | (1 << HART_LOAD) | (1 << HART_STORE)

/* ------------------------------------------------------------ commit during the load */
        NK_CONFIG_RUN 7000, CR_PART(2) + PR_WEIGHT, 2
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x4

        NK_EXPECT_CFG CR_STATUS, 0
        NK_EXPECT_CFG CR_COMMIT_STATUS, (2 << 16) | (0x4 << 4)
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(2) + PR_WEIGHT), 2
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(2) + PR_AXI_QUOTA), 1

/* Results in tile 0's memory: verdict, then the load's start and end, and
   the longest gap's start and end, as mcycle values. Hart 0 clears the
   verdict, which reset leaves unknown, and writes READY beside it. */
#define RESULT      0x10000f00
#define R_VERDICT   0
#define R_READY     8
#define R_LOAD_BEG  16
#define R_LOAD_END  24
#define R_LOAD_DONE 32
#define R_GAP_BEG   40
#define R_GAP_END   48
#define READY       0x600df1a6c0ffee27
#define PASSED      1

        .text
        .globl  main
main:
        li      s0, RESULT
        li      s5, READY
        li      t0, HART_LOAD
        beq     a0, t0, hart_load
        li      t0, HART_STORE
        beq     a0, t0, hart_store

        /* ------------------------------------------------------------ hart 0 waits and checks */
        sd      zero, R_VERDICT(s0)
        sd      zero, R_LOAD_DONE(s0)
        fence
        sd      s5, R_READY(s0)
        li      s1, WAIT_LIMIT
1:      ld      t0, R_VERDICT(s0)
        bnez    t0, 2f
        csrr    t1, mcycle
        bltu    t1, s1, 1b
        NK_FAIL 1
2:      NK_EXPECT t0, PASSED, 2
        fence
        ld      t0, R_LOAD_BEG(s0)
        ld      t1, R_LOAD_END(s0)
        ld      t2, R_GAP_BEG(s0)
        ld      t3, R_GAP_END(s0)

        /* the bound, on the cluster and the model */
        sub     t4, t3, t2
        li      t5, HOLD_LIMIT
        bgeu    t4, t5, hold_too_long
        sub     t4, t1, t0
        li      t5, MODEL_LOAD
        bltu    t4, t5, 3f

        /* the quota and the order of load and hold, on the cluster */
        li      t5, LOAD_MIN
        bltu    t4, t5, load_too_fast
        bgeu    t0, t2, hold_before_load
        bgeu    t2, t1, hold_after_load
        bltu    t3, t1, hold_ended_early
3:      li      a0, 0
        ret

hold_too_long:      NK_FAIL 3
load_too_fast:      NK_FAIL 4
hold_before_load:   NK_FAIL 5
hold_after_load:    NK_FAIL 6
hold_ended_early:   NK_FAIL 7

        /* ------------------------------------------------------------ hart 6: the strided load */
hart_load:
        NK_VECTOR_INIT
        li      t0, ELEMENTS
        vsetvli t1, t0, e8, m8, ta, ma
        la      a1, blocks
        li      a2, STRIDE
        li      t2, START
4:      csrr    t3, mcycle
        bltu    t3, t2, 4b
        vlse8.v v8, (a1), a2
        fence
        csrr    t4, mcycle
        vmsne.vi v0, v8, 0
        vcpop.m t5, v0
        bnez    t5, bad_data
5:      ld      t6, R_READY(s0)
        bne     t6, s5, 5b
        sd      t3, R_LOAD_BEG(s0)
        sd      t4, R_LOAD_END(s0)
        fence
        li      t6, 1
        sd      t6, R_LOAD_DONE(s0)
        li      a0, 0
        ret
bad_data:
        li      a0, 8
        ret

        /* ------------------------------------------------------------ hart 7: stores until LOOP_END */
hart_store:
        li      s1, NK_SMEM_BASE + HART_STORE * NK_SMEM_TILE_SIZE
        li      s2, LOOP_END
        li      s3, 0
        li      s4, 0
        li      s6, 0
        li      s7, 0
        csrr    t0, mcycle
6:      sd      s4, 0(s1)
        csrr    t2, mcycle
        sub     t3, t2, t0
        bgeu    s3, t3, 7f
        mv      s3, t3
        mv      s6, t0
        mv      s7, t2
7:      mv      t0, t2
        addi    s4, s4, 1
        bltu    t2, s2, 6b

8:      ld      t2, R_READY(s0)
        bne     t2, s5, 8b
9:      ld      t2, R_LOAD_DONE(s0)
        beqz    t2, 9b
        sd      s6, R_GAP_BEG(s0)
        sd      s7, R_GAP_END(s0)
        fence
        li      t1, PASSED
        sd      t1, R_VERDICT(s0)
        li      a0, 0
        ret

        .bss
        .balign 64
blocks:
        .zero   ELEMENTS * STRIDE
