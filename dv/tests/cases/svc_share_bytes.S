/* ==========================================================================
 * svc_share_bytes.S : byte stores against block reads at one home
 * ========================================================================== */
#include "nk_test.h"

/* Partition 2 (harts 8 to 11) sends byte stores to tile 5 and partition 3
   (harts 12 to 15) reads 64-byte blocks of tile 5, both at the same
   MESH_RATE and WEIGHT, with the partitions of Section 11.8 of the
   specification. A byte store costs two flits (request and ACK) and a block
   read six, so the two partitions must share the mesh flits equally
   although the reads move 32 times the bytes of the stores. Every hart
   offers far more than its bucket passes. svc_report.py counts the flits of
   each partition from the words that tile 5's banks access (testbench
   +bank_log). Hart 0 fills the blocks and waits for the others. */

#define CR_PART(p)      (0x1100 + 0x100 * (p))

/* ---------------------------------------------------------------- programming */
#define WEIGHT          2
#define MESH_RATE       0x0018
#define MESH_BURST      8
#define TAKING_PART     0xff01
#define HARTS           8

        .irp    p, 2, 3
        NK_CONFIG CR_PART(\p) + 0x0, 0
        NK_CONFIG CR_PART(\p) + 0x4, 0xfffffff
        NK_CONFIG CR_PART(\p) + 0x8, 7
        NK_CONFIG CR_PART(\p) + 0x80, WEIGHT
        NK_CONFIG CR_PART(\p) + 0x84, 0x80000000 | MESH_RATE
        NK_CONFIG CR_PART(\p) + 0x88, MESH_BURST
        .endr
        NK_CONFIG NK_CR_TILE_PART, 0xffaa5500
        NK_CONFIG NK_CR_COMMIT, 0xf
        NK_CONFIG NK_CR_FETCH_EN, TAKING_PART

#define TILE5      (NK_SMEM_BASE + 5 * NK_SMEM_TILE_SIZE)
#define TARGET     (TILE5 + 0x8000)
#define TARGET_END (TARGET + 0x1000)
#define STORES     (TILE5 + 0xa000)
#define STORE_AREA 0x200
#define STORES_END (STORES + 4 * STORE_AREA)
#define SYNC       (NK_SMEM_BASE + 0xf00)
#define MTIME      (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define READY      0x600df1a6c0ffee4d
#define WINDOWS    10
#define FIRST      2
#define STORE_RUN  64

/* Register use: s0 SYNC, s5 byte value or read checksum, s6 mtime minus
   mcycle, a2 next address, a3 and a4 this hart's area. */

/* Ends the loop at \again once the time base has left the last window. */
        .macro  UNTIL_END again
        csrr    t1, mcycle
        add     t1, t1, s6
        srli    t1, t1, 12
        li      t0, WINDOWS
        bltu    t1, t0, \again
        .endm

/* Waits for the load into \group and reads the next eight blocks. */
        .macro  NEXT group
        vredxor.vs v1, \group, v1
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
        bnez    s11, 2f

        /* ------------------------------------------------------------ hart 0 fills the blocks */
        li      t0, TARGET
        li      t1, TARGET_END
        li      t3, 0x0101010101010101
1:      sd      t3, 0(t0)
        add     t3, t3, t3
        addi    t0, t0, 8
        bltu    t0, t1, 1b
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
        csrr    t6, mcycle
        sub     a5, t6, t0
        bgeu    a5, t4, 5f
        mv      t4, a5
        srli    a5, a5, 1
        add     t0, t0, a5
        sub     s6, t1, t0
5:      addi    t3, t3, -1
        bnez    t3, 4b
        beqz    s11, wait_all
        li      s5, 0
        li      t0, 12
        bgeu    s11, t0, reads

        /* ==================================================================
         * Harts 8 to 11: byte stores, each hart in its own area
         * ================================================================== */
        addi    t0, s11, -8
        li      a3, STORES
        li      t1, STORE_AREA
        mul     t0, t0, t1
        add     a3, a3, t0
        add     a4, a3, t1
        mv      a2, a3
6:      li      t4, STORE_RUN
7:      sb      s5, 0(a2)
        addi    s5, s5, 1
        addi    a2, a2, 1
        bltu    a2, a4, 8f
        mv      a2, a3
8:      addi    t4, t4, -1
        bnez    t4, 7b
        UNTIL_END 6b
        j       finish

        /* ==================================================================
         * Harts 12 to 15: two 512-byte vector loads in flight
         * ================================================================== */
reads:
        li      a3, TARGET
        li      a4, TARGET_END
        mv      a2, a3
        li      t0, 64
        vsetvli zero, t0, e64, m8, tu, mu
        vmv.s.x v1, zero
        vle64.v v8, (a2)
        addi    a2, a2, 512
        vle64.v v16, (a2)
        addi    a2, a2, 512
9:      NEXT    v8
        NEXT    v16
        UNTIL_END 9b
        vredxor.vs v1, v8, v1
        vredxor.vs v1, v16, v1
        vmv.x.s s5, v1

finish:
        fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        mv      ra, s9
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 0 waits for the others */
wait_all:
        li      t1, HARTS
10:     ld      t0, 8(s0)
        bne     t0, t1, 10b
        fence
        sd      zero, 0(s0)
        mv      ra, s9
        li      a0, 0
        ret

/* the areas, windows and rates, for svc_report.py */
        .globl  svc_first, svc_windows, svc_target, svc_target_end
        .globl  svc_stores, svc_stores_end, svc_rate_2, svc_rate_3
        .set    svc_first, FIRST
        .set    svc_windows, WINDOWS
        .set    svc_target, TARGET
        .set    svc_target_end, TARGET_END
        .set    svc_stores, STORES
        .set    svc_stores_end, STORES_END
        .set    svc_rate_2, MESH_RATE
        .set    svc_rate_3, MESH_RATE
