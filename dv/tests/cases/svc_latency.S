/* ==========================================================================
 * svc_latency.S : a victim's 64-byte read latency with and without aggressors
 * ========================================================================== */
#include "nk_test.h"

/* The programming of Section 11.8 of the specification. Hart 0, the only
   active hart of partition 0 (the safety partition, alone on VC level 1),
   is the victim: it reads one 64-byte block at a time from tile 5, or from
   DRAM when LATENCY_DRAM is defined (svc_latency_dram.S), 256 cycles apart,
   so that its regulator never holds a read. It takes SAMPLES
   reads unloaded, then starts the aggressors of the scenario, waits 8,192
   cycles and takes SAMPLES reads under their load. Every latency is
   stored, and hart 0 reads them back at the end for svc_report.py. */

#define CR_PART(p)      (0x1100 + 0x100 * (p))

/* ---------------------------------------------------------------- Section 11.8 */
#define WEIGHT_0        4
#define WEIGHT_1        3
#define WEIGHT_2        2
#define WEIGHT_3        1
#define MESH_BURST      8
#ifdef LATENCY_DRAM
#define MESH_RATE_0     0x80000030
#define MESH_RATE_1     0x80000024
#define MESH_RATE_2     0x80000018
#define MESH_RATE_3     0x8000000c
#define AXI_QUOTA_0     26
#define AXI_QUOTA_1     19
#define AXI_QUOTA_2     13
#define AXI_QUOTA_3     6
#define AGGRESSORS      0xfff0
#else
#define MESH_RATE_0     0x80000020
#define MESH_RATE_1     0x80000020
#define MESH_RATE_2     0x80000010
#define MESH_RATE_3     0x80000008
#define PORT_RATE_1     0x80000080
#define PORT_BURST_1    16
#define AGGRESSORS      0xff20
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
#ifdef LATENCY_DRAM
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
        NK_CONFIG NK_CR_FETCH_EN, AGGRESSORS | 1

#define TARGET     (NK_SMEM_BASE + 5 * NK_SMEM_TILE_SIZE + 0x8000)
#define TARGET_END (TARGET + 0x1000)
#define SYNC       (NK_SMEM_BASE + 0xf00)
#define READY      0x600df1a6c0ffeeaa
#define SAMPLES    64
#define SPACING    256
#define SETTLE     8192

/* SYNC: 0 READY, 8 aggressors done, 16 GO, 24 STOP, 32 flags cleared */

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, a0
        mv      s9, ra
        li      s0, SYNC
        li      t2, READY
        vsetivli zero, 8, e64, m1, tu, mu
        bnez    s11, 2f

        /* ------------------------------------------------------------ hart 0 clears the flags */
        sd      zero, 0(s0)
        sd      zero, 8(s0)
        sd      zero, 16(s0)
        sd      zero, 24(s0)
        fence
#ifdef LATENCY_DRAM
        sd      t2, 0(s0)
#else
        sd      t2, 32(s0)
#endif
1:      ld      t1, 0(s0)
        bne     t1, t2, 1b
        j       victim

2:
#ifndef LATENCY_DRAM
        /* ------------------------------------------------------------ hart 5 fills the blocks */
        li      t0, 5
        bne     s11, t0, 3f
4:      ld      t1, 32(s0)
        bne     t1, t2, 4b
        li      t0, TARGET
        li      t1, TARGET_END
        li      t3, 0x0101010101010101
5:      sd      t3, 0(t0)
        add     t3, t3, t3
        addi    t0, t0, 8
        bltu    t0, t1, 5b
        fence
        sd      t2, 0(s0)
3:
#endif
6:      ld      t1, 0(s0)
        bne     t1, t2, 6b
        j       aggressor

        /* ==================================================================
         * Hart 0: the victim
         * ================================================================== */
victim:
#ifdef LATENCY_DRAM
        la      a3, victim_area
#else
        li      a3, TARGET
#endif
        la      s1, svc_latency
        call    sample_reads

        /* ------------------------------------------------------------ under the aggressors */
        li      t0, 1
        sd      t0, 16(s0)
        csrr    t0, mcycle
        li      t1, SETTLE
        add     t0, t0, t1
3:      csrr    t1, mcycle
        bltu    t1, t0, 3b
        call    sample_reads
        li      t0, 1
        sd      t0, 24(s0)

        /* ------------------------------------------------------------ every latency read back */
        li      t1, AGGRESSORS
        li      t2, 0
4:      andi    t3, t1, 1
        add     t2, t2, t3
        srli    t1, t1, 1
        bnez    t1, 4b
5:      ld      t0, 8(s0)
        bne     t0, t2, 5b
        fence
        la      a2, svc_latency
        li      t3, 2 * SAMPLES
6:      ld      a5, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 6b
        sd      zero, 0(s0)
        mv      ra, s9
        li      a0, 0
        ret

/* SAMPLES reads from a3 onwards, one at a time and SPACING cycles apart;
   each latency is stored at s1, which moves on. The reduction waits for
   every element of the block, where vmv.x.s alone would wait only for the
   first element group. */
sample_reads:
        li      t4, SAMPLES
        mv      a2, a3
7:      csrr    t0, mcycle
        vle64.v v1, (a2)
        vredxor.vs v2, v1, v2
        vmv.x.s t1, v2
        add     s5, s5, t1
        csrr    t2, mcycle
        sub     t3, t2, t0
        sd      t3, 0(s1)
        addi    s1, s1, 8
        addi    a2, a2, 64
        li      t1, SPACING
        add     t0, t0, t1
8:      csrr    t1, mcycle
        bltu    t1, t0, 8b
        addi    t4, t4, -1
        bnez    t4, 7b
        ret

        /* ==================================================================
         * Aggressors: two 512-byte loads in flight from GO to STOP
         * ================================================================== */
aggressor:
        ld      t0, 16(s0)
        beqz    t0, aggressor
#ifdef LATENCY_DRAM
        la      a3, areas
        slli    t0, s11, 12
        add     a3, a3, t0
        li      t0, 0x1000
        add     a4, a3, t0
#else
        li      a3, TARGET
        li      a4, TARGET_END
#endif
        mv      a2, a3
        li      s4, 0
        li      t0, 64
        vsetvli zero, t0, e64, m8, tu, mu
        vmv.s.x v1, zero
        vle64.v v8, (a2)
        addi    a2, a2, 512
        vle64.v v16, (a2)
        addi    a2, a2, 512
9:
        .irp    group, v8, v16
        vredxor.vs v1, \group, v1
        vmv.x.s t0, v1
        add     s5, s5, t0
        vle64.v \group, (a2)
        addi    a2, a2, 512
        bltu    a2, a4, 10f
        mv      a2, a3
10:
        .endr
        addi    s4, s4, 1
        andi    t0, s4, 7
        bnez    t0, 9b
        ld      t0, 24(s0)
        beqz    t0, 9b

        vredxor.vs v1, v8, v1
        vredxor.vs v1, v16, v1
        vmv.x.s t0, v1
        add     s5, s5, t0
        fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        mv      ra, s9
        li      a0, 0
        ret

        .bss
        .balign 4096
#ifdef LATENCY_DRAM
victim_area:
        .zero   4096
areas:
        .zero   16 * 4096
#endif

/* the layout of the latencies, for svc_report.py */
        .globl  svc_samples
        .set    svc_samples, SAMPLES

        .data
        .balign 64
        .globl  svc_latency
svc_latency:
        .zero   2 * SAMPLES * 8
