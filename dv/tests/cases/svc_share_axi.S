/* ==========================================================================
 * svc_share_axi.S : four partitions share the AXI port by their rates
 * ========================================================================== */
#include "nk_test.h"

/* The programming of Section 11.8 of the specification, AXI scenario.
   All sixteen harts read 64-byte blocks of their own DRAM area, eight
   reads in flight each, far more than their regulators let through, and
   count the reads they complete in each 4,096-cycle window of a common
   time base. Hart 0 reads every count back at the end, for
   svc_report.py. */

#define CR_PART(p)      (0x1100 + 0x100 * (p))

/* ---------------------------------------------------------------- Section 11.8, AXI scenario */
#define WEIGHT_0        4
#define WEIGHT_1        3
#define WEIGHT_2        2
#define WEIGHT_3        1
#define MESH_RATE_0     0x80000030
#define MESH_RATE_1     0x80000024
#define MESH_RATE_2     0x80000018
#define MESH_RATE_3     0x8000000c
#define MESH_BURST      8
#define AXI_QUOTA_0     26
#define AXI_QUOTA_1     19
#define AXI_QUOTA_2     13
#define AXI_QUOTA_3     6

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
        NK_CONFIG CR_PART(0) + 0x94, AXI_QUOTA_0
        NK_CONFIG CR_PART(1) + 0x94, AXI_QUOTA_1
        NK_CONFIG CR_PART(2) + 0x94, AXI_QUOTA_2
        NK_CONFIG CR_PART(3) + 0x94, AXI_QUOTA_3
        NK_CONFIG CR_PART(0) + 0x98, 1
        NK_CONFIG NK_CR_TILE_PART, 0xffaa5500
        NK_CONFIG NK_CR_COMMIT, 0xf
        NK_CONFIG NK_CR_FETCH_EN, 0xffff

#define SYNC       (NK_SMEM_BASE + 0xf00)
#define MTIME      (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define READY      0x600df1a6c0ffee99
#define WINDOWS    10
#define FIRST      2
#define HARTS      16

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, a0
        mv      s9, ra
        li      s0, SYNC
        li      t2, READY
        bnez    s11, 2f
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
3:      csrr    t0, mcycle
        ld      t1, 0(a2)
        mv      t5, t1
        csrr    t6, mcycle
        sub     a5, t6, t0
        bgeu    a5, t4, 4f
        mv      t4, a5
        srli    a5, a5, 1
        add     t0, t0, a5
        sub     s6, t1, t0
4:      addi    t3, t3, -1
        bnez    t3, 3b

        /* ------------------------------------------------------------ eight reads in flight */
        la      s8, svc_counts
        li      t0, WINDOWS * 8
        mul     t0, t0, s11
        add     s8, s8, t0
        la      a3, areas
        slli    t0, s11, 12
        add     a3, a3, t0
        li      t0, 0x1000
        add     a4, a3, t0
        mv      a2, a3
        vsetivli zero, 8, e64, m1, tu, mu
        li      s4, 0
        li      s5, 0
        csrr    t1, mcycle
        add     t1, t1, s6
        srli    s7, t1, 12
        .irp    k, 1, 2, 3, 4, 5, 6, 7, 8
        vle64.v v\k, (a2)
        addi    a2, a2, 64
        .endr

5:
        .irp    k, 1, 2, 3, 4, 5, 6, 7, 8
        vmv.x.s t0, v\k
        add     s5, s5, t0
        addi    s4, s4, 1
        vle64.v v\k, (a2)
        addi    a2, a2, 64
        bltu    a2, a4, 6f
        mv      a2, a3
6:      csrr    t1, mcycle
        add     t1, t1, s6
        srli    t1, t1, 12
        beq     t1, s7, 7f
        jal     ra, window_end
7:
        .endr
        j       5b

/* stores the count of the window that ended; after the last one, the
   reads in flight are drained and the hart finishes */
window_end:
        li      t2, WINDOWS
        bgeu    s7, t2, 8f
        slli    t2, s7, 3
        add     t2, t2, s8
        sd      s4, 0(t2)
8:      li      s4, 0
        mv      s7, t1
        li      t2, WINDOWS
        bgeu    s7, t2, finish
        ret

finish:
        .irp    k, 1, 2, 3, 4, 5, 6, 7, 8
        vmv.x.s t0, v\k
        add     s5, s5, t0
        .endr
        fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        bnez    s11, 11f

        /* ------------------------------------------------------------ hart 0 reads every count */
        li      t1, HARTS
9:      ld      t0, 8(s0)
        bne     t0, t1, 9b
        fence
        la      a2, svc_counts
        li      t3, 16 * WINDOWS
10:     ld      a5, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 10b
        sd      zero, 0(s0)
11:     mv      ra, s9
        li      a0, 0
        ret

        .bss
        .balign 4096
areas:
        .zero   16 * 4096

/* the layout of the counts, for svc_report.py */
        .globl  svc_first, svc_windows
        .set    svc_first, FIRST
        .set    svc_windows, WINDOWS

        .data
        .balign 64
        .globl  svc_counts
svc_counts:
        .zero   16 * WINDOWS * 8
