/* ==========================================================================
 * part_axi_ids.S : every AXI ID in use, responses out of order, quotas
 * ========================================================================== */
#include "nk_test.h"

/* One partition per row of tiles, with AXI ID quotas 4, 12, 20 and 28 (64
   in all) and weights 1 to 4. The cluster check runs with a DRAM slave
   that answers after 400 to 900 cycles in random order
   (dv/tests/cases/cluster_plusargs.txt), so the sixteen harts, each with
   up to sixteen requests in flight, hold all 64 IDs at once, and the
   testbench fails the run if fewer than 64 bursts were ever outstanding.
   Every hart writes its own DRAM area with vector stores, reads it back
   while the stores are still in flight, and stores and at once loads
   single words. Every byte must come back as written.

   A hart keeps at most seven vector writes outstanding (Section 8.4 of the
   specification), so the four harts of partition 3 reach its quota of 28
   only when all of them are at that limit at once. With IDS_SPREAD
   (part_axi_ids_spread.S) partitions 0 to 3 hold 1, 3, 5 and 7 tiles, so
   each hart needs only four bursts outstanding for every quota to be
   full, but partitions then share rows and VC level 0 with their buckets
   disabled, which rule 6 of Section 11.8 does not cover. With IDS_EVEN
   (part_axi_ids_even.S) each row stays one partition and every quota is
   16, four bursts a hart. With IDS_61 (part_axi_ids_61.S) the quotas are
   61, 1, 1 and 1, the largest the sum rule of Section 4.3 allows for one
   partition, and only the harts of partition 0 and the first hart of each
   other row run. Each of them reads its own area, zero since load, with
   strided loads of 64 elements, one element in each 64-byte block.
   Partitions 1 to 3 each hold their one ID and keep reads waiting, so the
   pool is full only when partition 0 holds all 61 of its IDs. A hart keeps
   at most four element reads of a strided load in flight (Section 8.4 of
   the specification), so partition 0 holds at most 20 IDs and the check
   of 64 bursts fails. */

#define CR_PART(p)      (0x1100 + 0x100 * (p))
#define ROUNDS  1
#define WORDS   8
#define SYNC    0x10000f00
#define READY   0x600df1a6c0ffee24

        .irp    p, 1, 2, 3
        NK_CONFIG CR_PART(\p) + 0x0, 0
        NK_CONFIG CR_PART(\p) + 0x4, 0xfffffff
        NK_CONFIG CR_PART(\p) + 0x8, 7
        .endr
        .irp    p, 0, 1, 2, 3
        NK_CONFIG CR_PART(\p) + 0x80, \p + 1
#if defined(IDS_EVEN)
        NK_CONFIG CR_PART(\p) + 0x94, 16
#elif defined(IDS_61)
        .if \p == 0
        NK_CONFIG CR_PART(\p) + 0x94, 61
        .else
        NK_CONFIG CR_PART(\p) + 0x94, 1
        .endif
#else
        NK_CONFIG CR_PART(\p) + 0x94, 4 + 8 * \p
#endif
        .endr
#ifdef IDS_SPREAD
        NK_CONFIG NK_CR_TILE_PART, 0xfffeaa54
#else
        NK_CONFIG NK_CR_TILE_PART, 0xffaa5500
#endif
        NK_CONFIG NK_CR_COMMIT, 0xf
#ifdef IDS_61
#define HARTS   7
#define LOADS_P0 4
        NK_CONFIG NK_CR_FETCH_EN, 0x111f
#else
#define HARTS   16
        NK_CONFIG NK_CR_FETCH_EN, 0xffff
#endif

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, a0
        la      s0, areas
        slli    t0, s11, 12
        add     s0, s0, t0
        li      t0, 64
        vsetvli zero, t0, e64, m8, tu, mu
        vid.v   v8
        slli    t0, s11, 40
        vadd.vx v8, v8, t0
        li      s2, SYNC
        li      t2, READY
        bnez    s11, 1f
        sd      zero, 8(s2)
        fence
        sd      t2, 0(s2)
1:      ld      t1, 0(s2)
        bne     t1, t2, 1b
#ifdef IDS_61
        j       reads
#endif

        li      s1, ROUNDS
2:
        /* ------------------------------------------------------------ 32 writes, then the first 8 read back */
        slli    t0, s1, 32
        vadd.vx v16, v8, t0
        mv      t1, s0
        .rept   4
        vse64.v v16, (t1)
        addi    t1, t1, 512
        .endr
        vle64.v v24, (s0)
        vmsne.vv v0, v24, v16
        vcpop.m t2, v0
        bnez    t2, lost

        /* ------------------------------------------------------------ single words of the other half */
        li      t4, 0
        li      s3, 2048
        add     s3, s3, s0
3:      slli    t5, t4, 6
        add     t5, t5, s3
        slli    t3, s1, 16
        add     t3, t3, t4
        sd      t3, 16(t5)
        ld      t6, 16(t5)
        bne     t6, t3, lost
        addi    t4, t4, 1
        li      t5, WORDS
        bne     t4, t5, 3b

        addi    s1, s1, -1
        bnez    s1, 2b

        /* ------------------------------------------------------------ the last block of the stores read back */
        fence
        addi    t1, s0, 1536
        vle64.v v24, (t1)
        li      t0, 1
        slli    t0, t0, 32
        vadd.vx v16, v8, t0
        vmsne.vv v0, v24, v16
        vcpop.m t2, v0
        bnez    t2, lost

        /* ------------------------------------------------------------ hart 0 ends after every hart */
finish:
        fence
        addi    t0, s2, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        bnez    s11, 5f
        li      t1, HARTS
4:      ld      t0, 8(s2)
        bne     t0, t1, 4b
        sd      zero, 0(s2)
5:      li      a0, 0
        ret
lost:
        li      a0, 1
        ret

#ifdef IDS_61
        /* ------------------------------------------------------------ reads only */
        /* Partition 0 repeats its loads, so that it reaches its quota while
           the single harts of the other rows still wait at theirs. */
reads:
        li      s1, 1
        li      t0, 4
        bgeu    s11, t0, 6f
        li      s1, LOADS_P0
6:      li      t1, 64
        vlse64.v v24, (s0), t1
        vmsne.vi v0, v24, 0
        vcpop.m t2, v0
        bnez    t2, lost
        addi    s1, s1, -1
        bnez    s1, 6b
        j       finish
#endif

        .bss
        .balign 4096
areas:
        .zero   16 * 4096
