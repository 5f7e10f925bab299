/* ==========================================================================
 * part_commit_stores.S : a commit with vector and posted stores in flight
 * ========================================================================== */
#include "nk_test.h"

/* Partition 1 (harts 1 to 3) is regulated to 1/8 flit per cycle and works
   on tile 9: region A stays open to it and region R is taken away by a
   commit. When the SoC moves mtime to 2^32 (marker 1), hart 1 issues four
   512-byte vector stores to R, hart 2 ten posted stores to R and sixteen
   AMO increments of one counter in A, and hart 3 loads from R in a loop.
   300 cycles later the SoC commits a table in which partition 1 has lost R
   and tile 3 has moved to partition 3, which never had R, and then moves
   mtime to 2^33 (marker 2).

   The stores and AMOs were checked under the old table, so all of them
   land, each once. Hart 3's loads return data up to some point and fault
   from there on. After marker 2 every hart of the two partitions faults on
   a store to R. Partition 2 (harts 8 and 10) is not involved: it reads
   tile 9 and DRAM throughout, and its worst latency while the commit runs
   must stay within twice its worst before marker 1. Each of the two harts
   writes its figures only once both have ended their measurement, because
   its four stores to one DRAM block are issued one after another at nk_axi
   and would hold the other hart's next DRAM read behind them in the
   partition's queue. The standalone model
   leaves out the run-time writes, so there the waits end after POLLS
   reads and no fault is expected.

   With POSTED_STREAM (part_commit_posted.S) hart 2 sends 48 posted stores,
   which its regulator spreads over about 770 cycles, so the commit falls
   inside the stream. The stores shown before the hold land and the later
   ones fault, so the words written form a prefix and the rest keep the
   pattern. On the cluster at least one store must fault. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm
#define CR_PART(p)      (0x1100 + 0x100 * (p))
#define CR_MTIME_HI     0x001c

#define FLAGS      0x10000f00
#define REGION_A   0x10120000
#define REGION_R   0x10122000
#define REGION_P2  0x10124000
#define MTIME      (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define READY      0x600df1a6c0ffee23
#define PATTERN    0x5aa5c33c0ff0e11e
#define VSTORES    4
#ifdef POSTED_STREAM
#define POSTED     48
#else
#define POSTED     10
#endif
#define AMOS       16
#define LOADS      64
#define SAMPLES    32
#define POLLS      6000

        /* ------------------------------------------------------------ tables before the start */
        .irp    p, 1, 2, 3
        WINDOW(\p, 0, 0x80000, 0x80eff, 7)
        WINDOW(\p, 1, 0x02000, 0x0200f, 3)
        WINDOW(\p, 2, 0x10000, 0x10000, 3)
        .endr
        WINDOW(1, 3, 0x10120, 0x10120, 3)
        WINDOW(1, 4, 0x10122, 0x10123, 3)
        WINDOW(2, 3, 0x10124, 0x10124, 3)
        WINDOW(3, 3, 0x10120, 0x10120, 3)
        NK_CONFIG CR_PART(1) + 0x84, 0x80000020
        NK_CONFIG CR_PART(1) + 0x88, 8
        NK_CONFIG CR_PART(1) + 0x98, 1
        NK_CONFIG CR_PART(3) + 0x98, 1
        NK_CONFIG NK_CR_TILE_PART, 0x220054
        NK_CONFIG NK_CR_COMMIT, 0xf
        NK_CONFIG NK_CR_FETCH_EN, 0x50f

        /* ------------------------------------------------------------ while the harts run */
        NK_CONFIG_RUN 12000, CR_MTIME_HI, 1
        NK_CONFIG_RUN 300, CR_WIN(1, 4) + 8, 0
        NK_CONFIG_RUN 0, NK_CR_TILE_PART, 0x2200d4
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0xa
        NK_CONFIG_RUN 0, CR_MTIME_HI, 2

/* FLAGS: 0 READY, 8 harts done, 16 loads hart 3 completed, 24 probes that
   faulted, 32 posted stores that faulted, 40 harts of partition 2 that ended
   their measurement. commit_latency holds the worst
   latencies of hart 8 (bytes 0 to 31) and hart 10 (bytes 32 to 63): tile 9
   before, tile 9 during, DRAM before, DRAM during. It lies in DRAM because
   the cluster trace shows the value of a DRAM load at retirement, and a
   tile memory load only as pending. */

        .text
        .globl  main
main:
        mv      s11, a0
        mv      s9, ra
        li      s0, FLAGS
        beqz    s11, observer
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1
        NK_VECTOR_INIT
        li      t2, READY
1:      ld      t1, 0(s0)
        bne     t1, t2, 1b
        li      t0, 8
        bgeu    s11, t0, bystander
        li      t0, 1
        beq     s11, t0, vector_stores
        li      t0, 2
        beq     s11, t0, posted_stores

        /* ==================================================================
         * Hart 3: loads from R until they fault
         * ================================================================== */
        li      a0, 1
        call    wait_marker
        li      s1, REGION_R + 0x1800
        li      s2, 0
        li      s3, 0
        li      s4, PATTERN
2:      slli    t0, s2, 3
        andi    t0, t0, 0x3f8
        add     t0, t0, s1
        ld      t1, 0(t0)
        bltz    s10, 3f
        li      s10, -1
        li      s3, 1
        j       4f
3:      bnez    s3, loaded_after_fault
        bne     t1, s4, wrong_data
        addi    t0, s0, 16
        li      t2, 1
        amoadd.d zero, t2, (t0)
4:      addi    s2, s2, 1
        li      t0, LOADS
        bne     s2, t0, 2b
        j       probe

loaded_after_fault:
        NK_FAIL 1
wrong_data:
        NK_FAIL 2

        /* ==================================================================
         * Hart 1: vector stores to R
         * ================================================================== */
vector_stores:
        li      t0, 64
        vsetvli zero, t0, e64, m8, tu, mu
        vid.v   v8
        li      a0, 1
        call    wait_marker
        li      s1, REGION_R
        .irp    k, 0, 1, 2, 3
        vadd.vx v16, v8, s1
        vse64.v v16, (s1)
        addi    s1, s1, 512
        .endr
        NK_EXPECT s10, -1, 3
        j       probe

        /* ==================================================================
         * Hart 2: posted stores to R and AMOs to A
         * ================================================================== */
posted_stores:
        li      a0, 1
        call    wait_marker
        li      s1, REGION_R + 0x1000
        li      t2, POSTED
        li      s3, 0
5:      sd      s1, 0(s1)
#ifdef POSTED_STREAM
        bltz    s10, 26f
        li      s10, -1
        addi    s3, s3, 1
26:
#endif
        addi    s1, s1, 8
        addi    t2, t2, -1
        bnez    t2, 5b
        sd      s3, 32(s0)
        li      s1, REGION_A
        li      t2, AMOS
        li      t1, 1
6:      amoadd.d zero, t1, (s1)
        addi    t2, t2, -1
        bnez    t2, 6b
        NK_EXPECT s10, -1, 4

        /* ------------------------------------------------------------ a store to R after marker 2 */
probe:
        fence
        li      a0, 2
        call    wait_marker
        li      s10, -1
        li      s1, REGION_R + 0x1f00
        slli    t0, s11, 3
        add     s1, s1, t0
        sd      s11, 0(s1)
        li      t0, MTIME
        ld      t1, 0(t0)
        srli    t1, t1, 33
        beqz    t1, 7f
        NK_EXPECT s10, 7, 5
        addi    t0, s0, 24
        li      t1, 1
        amoadd.d zero, t1, (t0)
        j       done
7:      NK_EXPECT s10, -1, 9
        j       done

        /* ==================================================================
         * Harts 8 and 10, partition 2: latency before and during the commit
         * ================================================================== */
bystander:
        addi    t0, s11, -8
        slli    t0, t0, 4
        la      s1, commit_latency
        add     s1, s1, t0
        li      s2, REGION_P2
        la      s3, dram_area
        li      s4, 0
        li      s5, 0
        li      s6, 0
        li      s7, 0

        /* before marker 1 */
        li      s8, SAMPLES
8:      mv      a0, s2
        call    timed_load
        bgeu    s4, a0, 9f
        mv      s4, a0
9:      mv      a0, s3
        call    timed_load
        bgeu    s6, a0, 10f
        mv      s6, a0
10:     addi    s8, s8, -1
        bnez    s8, 8b
        li      a0, 1
        call    wait_marker

        /* from marker 1 to marker 2 */
        li      s8, POLLS
11:     mv      a0, s2
        call    timed_load
        bgeu    s5, a0, 12f
        mv      s5, a0
12:     mv      a0, s3
        call    timed_load
        bgeu    s7, a0, 13f
        mv      s7, a0
13:     li      t0, MTIME
        ld      t1, 0(t0)
        srli    t1, t1, 33
        bnez    t1, 14f
        addi    s8, s8, -1
        bnez    s8, 11b

        /* both harts measured */
14:     addi    t0, s0, 40
        li      t1, 1
        amoadd.d zero, t1, (t0)
        li      t3, POLLS
        li      t4, 2
30:     ld      t1, 40(s0)
        beq     t1, t4, 31f
        addi    t3, t3, -1
        bnez    t3, 30b
31:     sd      s4, 0(s1)
        sd      s5, 8(s1)
        sd      s6, 16(s1)
        sd      s7, 24(s1)
        slli    t0, s4, 1
        bltu    t0, s5, slow
        slli    t0, s6, 1
        bltu    t0, s7, slow

done:
        fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        mv      ra, s9
        li      a0, 0
        ret

slow:
        NK_FAIL 6

/* Cycles of one load from a0, from the mcycle before it to the mcycle after
   its value is used. The routine lies in one cache line, so the refill of
   its first call ends before the first mcycle read. */
        .balign 64
timed_load:
        csrr    t0, mcycle
        ld      t1, 0(a0)
        add     t1, t1, zero
        csrr    t2, mcycle
        sub     a0, t2, t0
        ret

/* Waits until mtime reaches a0 x 2^32 or POLLS reads have passed. */
wait_marker:
        li      t3, POLLS
        slli    t4, a0, 32
        li      t5, MTIME
15:     ld      t6, 0(t5)
        bgeu    t6, t4, 16f
        addi    t3, t3, -1
        bnez    t3, 15b
16:     ret

/* A load or store access fault leaves mcause in s10 and skips the
   instruction. */
        .balign 4
handler:
        csrr    s10, mcause
        li      t6, 5
        beq     s10, t6, 17f
        li      t6, 7
        bne     s10, t6, unexpected
17:     csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
unexpected:
        NK_FAIL 7

        /* ==================================================================
         * Hart 0, partition 0: prepares R and A, checks them at the end
         * ================================================================== */
observer:
#ifdef POSTED_STREAM
        li      t0, REGION_R + 0x1000
        li      t1, 0x1000
#else
        li      t0, REGION_R + 0x1800
        li      t1, 0x800
#endif
        li      t2, PATTERN
18:     sd      t2, 0(t0)
        addi    t0, t0, 8
        addi    t1, t1, -8
        bnez    t1, 18b
        li      t0, REGION_A
        sd      zero, 0(t0)
        sd      zero, 8(s0)
        sd      zero, 16(s0)
        sd      zero, 24(s0)
        sd      zero, 32(s0)
        sd      zero, 40(s0)
        fence
        li      t0, READY
        sd      t0, 0(s0)
        li      t2, 5
19:     ld      t0, 8(s0)
        bne     t0, t2, 19b
        fence

        /* latencies of harts 8 and 10, read for svc_report.py */
        la      t0, commit_latency
        li      t1, 8
25:     ld      t2, 0(t0)
        addi    t0, t0, 8
        addi    t1, t1, -1
        bnez    t1, 25b

        /* every vector and posted store landed once */
        li      t2, 0
        li      s1, REGION_R
20:     slli    t0, t2, 3
        add     t0, t0, s1
        ld      t1, 0(t0)
        andi    t3, t2, 63
        andi    t4, t2, -64
        slli    t4, t4, 3
        add     t4, t4, s1
        add     t3, t3, t4
        bne     t1, t3, lost
        addi    t2, t2, 1
        li      t0, 64 * VSTORES
        bne     t2, t0, 20b
        li      t2, 0
        li      s1, REGION_R + 0x1000
        li      t5, POSTED
#ifdef POSTED_STREAM
        /* the stores written are a prefix, the faulting ones left the
           pattern, and on the cluster the commit fell inside the stream */
        ld      t3, 32(s0)
        sub     t5, t5, t3
        li      t0, MTIME
        ld      t1, 0(t0)
        srli    t1, t1, 33
        beqz    t1, 21f
        beqz    t3, not_crossed
#endif
21:     beq     t2, t5, 27f
        slli    t0, t2, 3
        add     t0, t0, s1
        ld      t1, 0(t0)
        bne     t1, t0, lost
        addi    t2, t2, 1
        j       21b
27:
#ifdef POSTED_STREAM
        li      t5, POSTED
        li      t4, PATTERN
28:     beq     t2, t5, 29f
        slli    t0, t2, 3
        add     t0, t0, s1
        ld      t1, 0(t0)
        bne     t1, t4, lost
        addi    t2, t2, 1
        j       28b
29:
#endif

        /* every AMO counted once */
        li      t0, REGION_A
        ld      t1, 0(t0)
        li      t2, AMOS
        bne     t1, t2, lost

        /* the probes faulted on all three harts and left R alone, or on
           none and wrote it */
        ld      t3, 24(s0)
        beqz    t3, 22f
        li      t0, 3
        bne     t3, t0, lost
22:     li      t2, 1
        li      s1, REGION_R + 0x1f00
23:     slli    t0, t2, 3
        add     t0, t0, s1
        ld      t1, 0(t0)
        li      t4, PATTERN
        bnez    t3, 24f
        mv      t4, t2
24:     bne     t1, t4, lost
        addi    t2, t2, 1
        li      t0, 4
        bne     t2, t0, 23b

        sd      zero, 0(s0)
        mv      ra, s9
        li      a0, 0
        ret
lost:
        NK_FAIL 8
not_crossed:
        NK_FAIL 10

        .data
        .balign 64
dram_area:
        .dword  PATTERN
        .balign 64
        .globl  commit_latency
commit_latency:
        .zero   64
