/* ==========================================================================
 * svc_share_bank.S : four partitions share one tile's memory by their rates
 * ========================================================================== */
#include "nk_test.h"

/* The programming of Section 11.8 of the specification, bank scenario, or
   the AXI scenario when SHARE_AXI is defined (svc_share_axi.S). In the bank
   scenario tile 5's memory is read in 64-byte blocks by its own hart
   (partition 1, through the tile port) and by the twelve harts of
   partitions 0, 2 and 3 (through tile 5's router port); in the AXI
   scenario all sixteen harts read blocks of their own DRAM area.

   Every hart keeps two 512-byte vector loads (sixteen 64-byte reads) in
   flight, far more than its regulator lets through, and credits the eight
   reads of each load when a reduction over it completes. The credit is
   split between two 4,096-cycle windows of a common time base in
   proportion to the time on each side of the boundary, and kept in 1/256
   of a read. Hart 0 reads every count back at the end, for
   svc_report.py, which judges the bank scenario on the words that tile
   5's banks read instead (the testbench's +bank_log). */

#define CR_PART(p)      (0x1100 + 0x100 * (p))

/* ---------------------------------------------------------------- Section 11.8 */
#define WEIGHT_0        4
#define WEIGHT_1        3
#define WEIGHT_2        2
#define WEIGHT_3        1
#define MESH_BURST      8
#ifdef SHARE_AXI
#define MESH_RATE_0     0x80000030
#define MESH_RATE_1     0x80000024
#define MESH_RATE_2     0x80000018
#define MESH_RATE_3     0x8000000c
#define AXI_QUOTA_0     26
#define AXI_QUOTA_1     19
#define AXI_QUOTA_2     13
#define AXI_QUOTA_3     6
#define TAKING_PART     0xffff
#define HARTS           16
#else
#define MESH_RATE_0     0x80000020
#define MESH_RATE_1     0x80000020
#define MESH_RATE_2     0x80000010
#define MESH_RATE_3     0x80000008
#define PORT_RATE_1     0x80000080
#define PORT_BURST_1    16
#define TAKING_PART     0xff2f
#define HARTS           13
#endif

        .irp    p, 1, 2, 3
        NK_CONFIG CR_PART(\p) + 0x0, 0
        NK_CONFIG CR_PART(\p) + 0x4, 0xfffffff
        NK_CONFIG CR_PART(\p) + 0x8, 7
        .endr
        NK_CONFIG CR_PART(0) + 0x80, WEIGHT_0
        NK_CONFIG CR_PART(1) + 0x80, WEIGHT_1
        NK_CONFIG CR_PART(2) + 0x80, WEIGHT_2
        NK_CONFIG CR_PART(3) + 0x80, WEIGHT_3
        NK_CONFIG CR_PART(0) + 0x84, MESH_RATE_0
        NK_CONFIG CR_PART(1) + 0x84, MESH_RATE_1
        NK_CONFIG CR_PART(2) + 0x84, MESH_RATE_2
        NK_CONFIG CR_PART(3) + 0x84, MESH_RATE_3
        .irp    p, 0, 1, 2, 3
        NK_CONFIG CR_PART(\p) + 0x88, MESH_BURST
        .endr
#ifdef SHARE_AXI
        NK_CONFIG CR_PART(0) + 0x94, AXI_QUOTA_0
        NK_CONFIG CR_PART(1) + 0x94, AXI_QUOTA_1
        NK_CONFIG CR_PART(2) + 0x94, AXI_QUOTA_2
        NK_CONFIG CR_PART(3) + 0x94, AXI_QUOTA_3
#else
        NK_CONFIG CR_PART(1) + 0x8c, PORT_RATE_1
        NK_CONFIG CR_PART(1) + 0x90, PORT_BURST_1
#endif
        NK_CONFIG CR_PART(0) + 0x98, 1
        NK_CONFIG NK_CR_TILE_PART, 0xffaa5500
        NK_CONFIG NK_CR_COMMIT, 0xf
        NK_CONFIG NK_CR_FETCH_EN, TAKING_PART

#define TARGET     (NK_SMEM_BASE + 5 * NK_SMEM_TILE_SIZE + 0x8000)
#define TARGET_END (TARGET + 0x1000)
#define SYNC       (NK_SMEM_BASE + 0xf00)
#define MTIME      (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define READY      0x600df1a6c0ffee99
#define WINDOWS    10
#define FIRST      2
#define CREDIT     (8 * 256)

/* Register use: s0 SYNC, s3 time of the last credit, s4 credit of the
   current window, s6 mtime minus mcycle, s7 current window, s8 this hart's
   counts, s10 the credit of one load, a2 next block, a3 and a4 the area
   read. */

/* Credits the eight reads of the load just completed. */
        .macro  CREDIT_READS
        csrr    t1, mcycle
        add     t1, t1, s6
        srli    t2, t1, 12
        bne     t2, s7, 1f
        add     s4, s4, s10
        j       2f
1:      jal     ra, window_end
2:      mv      s3, t1
        .endm

/* Waits for the load into \group, credits it and reads the next blocks. */
        .macro  NEXT group
        vredxor.vs v1, \group, v1
        vmv.x.s t0, v1
        add     s5, s5, t0
        CREDIT_READS
        vle64.v \group, (a2)
        addi    a2, a2, 512
        bltu    a2, a4, 3f
        mv      a2, a3
3:
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, a0
        mv      s9, ra
        li      s0, SYNC
        li      t2, READY
#ifdef SHARE_AXI
        bnez    s11, 2f
#else
        li      t0, 5
        bne     s11, t0, 2f

        /* ------------------------------------------------------------ hart 5 fills the blocks */
        li      t0, TARGET
        li      t1, TARGET_END
        li      t3, 0x0101010101010101
1:      sd      t3, 0(t0)
        add     t3, t3, t3
        addi    t0, t0, 8
        bltu    t0, t1, 1b
#endif
        sd      zero, 8(s0)
        fence
        sd      t2, 0(s0)
2:      ld      t1, 0(s0)
        bne     t1, t2, 2b

        /* ------------------------------------------------------------ common time base */
        /* offset = mtime - mcycle, from the sample with the shortest read */
        li      t3, 8
        li      t4, -1
        li      a2, MTIME
4:      csrr    t0, mcycle
        ld      t1, 0(a2)
        mv      t5, t1
        csrr    t6, mcycle
        sub     a5, t6, t0
        bgeu    a5, t4, 5f
        mv      t4, a5
        srli    a5, a5, 1
        add     t0, t0, a5
        sub     s6, t1, t0
5:      addi    t3, t3, -1
        bnez    t3, 4b

        /* ------------------------------------------------------------ two loads in flight */
        la      s8, svc_counts
        li      t0, WINDOWS * 8
        mul     t0, t0, s11
        add     s8, s8, t0
#ifdef SHARE_AXI
        la      a3, areas
        slli    t0, s11, 12
        add     a3, a3, t0
        li      t0, 0x1000
        add     a4, a3, t0
        mv      a2, a3
#else
        li      a3, TARGET
        li      a4, TARGET_END
        mv      a2, a3
#endif
        /* Run window_end once with a zero credit before the loads, so that
           its code is in the instruction cache. Its first refill would
           otherwise come from DRAM through the partition's own bucket in
           the third window and cost p3 a whole read per hart there. */
        li      s10, 0
        li      s4, 0
        li      s7, 0
        li      s3, 0
        li      t1, 1 << 12
        li      t2, 0
        jal     ra, window_end

        li      t0, 64
        vsetvli zero, t0, e64, m8, tu, mu
        vmv.s.x v1, zero
        li      s10, CREDIT
        li      s4, 0
        li      s5, 0
        csrr    t1, mcycle
        add     s3, t1, s6
        srli    s7, s3, 12
        vle64.v v8, (a2)
        addi    a2, a2, 512
        vle64.v v16, (a2)
        addi    a2, a2, 512
6:      NEXT    v8
        NEXT    v16
        j       6b

/* A window boundary lies between s3 and t1: the old window gets the part
   of the credit before it. After the last window the loads in flight are
   drained and the hart finishes. */
window_end:
        addi    t3, s7, 1
        slli    t3, t3, 12
        sub     t4, t3, s3
        mul     t4, t4, s10
        sub     t5, t1, s3
        divu    t4, t4, t5
        add     s4, s4, t4
        li      t5, WINDOWS
        bgeu    s7, t5, 7f
        slli    t5, s7, 3
        add     t5, t5, s8
        sd      s4, 0(t5)
7:      sub     s4, s10, t4
        mv      s7, t2
        li      t5, WINDOWS
        bgeu    s7, t5, finish
        ret

finish:
        vredxor.vs v1, v8, v1
        vredxor.vs v1, v16, v1
        vmv.x.s t0, v1
        add     s5, s5, t0
        fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        bnez    s11, 10f

        /* ------------------------------------------------------------ hart 0 reads every count */
        li      t1, HARTS
8:      ld      t0, 8(s0)
        bne     t0, t1, 8b
        fence
        la      a2, svc_counts
        li      t3, 16 * WINDOWS
9:      ld      a5, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 9b
        sd      zero, 0(s0)
10:     mv      ra, s9
        li      a0, 0
        ret

/* the layout of the counts and the area read, for svc_report.py */
        .globl  svc_first, svc_windows, svc_target, svc_target_end
        .set    svc_first, FIRST
        .set    svc_windows, WINDOWS
        .set    svc_target, TARGET
        .set    svc_target_end, TARGET_END

#ifdef SHARE_AXI
        .bss
        .balign 4096
areas:
        .zero   16 * 4096
#endif

        .data
        .balign 64
        .globl  svc_counts
svc_counts:
        .zero   16 * WINDOWS * 8
