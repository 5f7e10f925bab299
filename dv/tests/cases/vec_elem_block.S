/* ==========================================================================
 * vec_elem_block.S : element requests that the tile port blocks
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Hart 0 runs in partition 1, whose windows open the program's DRAM, the
   first four pages of tile 0, one page of the hole above the cluster
   control region and the first page of that region. The element check
   passes every element there, and the tile port blocks the element in the
   hole and the vector element in the control region. Every trap is logged
   as mcause, mtval and vstart in trap_log and the instruction is skipped. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm

#define TILE0     0x10000000
#define HOLE      0x03000000
#define CONTROL   0x02000000

        WINDOW(1, 0, 0x80000, 0x80eff, 7)
        WINDOW(1, 1, 0x10000, 0x10003, 3)
        WINDOW(1, 2, 0x3000, 0x3000, 3)
        WINDOW(1, 3, 0x2000, 0x2000, 3)
        NK_CONFIG NK_CR_TILE_PART, 0x1
        NK_CONFIG NK_CR_COMMIT, 0x3

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        la      t0, handler
        csrw    mtvec, t0
        la      s8, trap_log
        KEEP_INIT
        li      s0, TILE0

        /* ------------------------------------------------------------ known contents */
        vsetvli t0, zero, e8, m8, tu, mu
        PATTERN v16, 5, 0x13
        li      t1, TILE0 + 0x1000
        vse8.v  v16, (t1)
        la      t1, dram_data
        vse8.v  v16, (t1)

        /* ------------------------------------------------------------ element addresses */
        /* loads: tile 0, DRAM, the hole, tile 0; stores: tile 0, DRAM,
           the control region, tile 0 */
        la      t1, load_addr
        li      t0, TILE0 + 0x1008
        sd      t0, 0(t1)
        la      t0, dram_data + 16
        sd      t0, 8(t1)
        li      t0, HOLE + 0x40
        sd      t0, 16(t1)
        li      t0, TILE0 + 0x1020
        sd      t0, 24(t1)
        la      t1, store_addr
        li      t0, TILE0 + 0x1100
        sd      t0, 0(t1)
        la      t0, dram_data + 0x100
        sd      t0, 8(t1)
        li      t0, CONTROL + 0x10
        sd      t0, 16(t1)
        li      t0, TILE0 + 0x1110
        sd      t0, 24(t1)
        fence

        /* ------------------------------------------------------------ indexed load blocked at element 2 */
        vsetivli zero, 4, e64, m1, tu, mu
        la      t1, load_addr
        vle64.v v4, (t1)
        vmv.v.i v8, 0
        vluxei64.v v8, (zero), v4
        KEEP    v8

        /* the same with the element in the hole masked off */
        li      t0, 0xb
        vmv.s.x v0, t0
        vmv.v.i v8, 0
        vluxei64.v v8, (zero), v4, v0.t
        KEEP    v8

        /* ------------------------------------------------------------ indexed store blocked at element 2 */
        la      t1, store_addr
        vle64.v v5, (t1)
        PATTERN v9, 0x10001, 0x700
        vsuxei64.v v9, (zero), v5
        li      t0, TILE0 + 0x1100
        ld      a0, 0(t0)
        ld      a1, 16(t0)
        la      t0, dram_data + 0x100
        ld      a2, 0(t0)

        /* ------------------------------------------------------------ strided load from the hole */
        vsetivli zero, 3, e32, m1, tu, mu
        vmv.v.i v10, 0
        li      t1, HOLE + 0x80
        li      t2, -4
        vlse32.v v10, (t1), t2
        KEEP    v10

        /* ------------------------------------------------------------ results */
        la      t0, trap_log
        sub     t0, s8, t0
        NK_EXPECT t0, 3 * 24, 1
        la      a0, trap_log
        li      a1, 128
        call    show_bytes
        KEEP_CHECK
        mv      ra, s9
        li      a0, 0
        ret

/* ==========================================================================
 * Handler
 * ========================================================================== */
        .balign 4
handler:
        csrr    a2, mcause
        csrr    a3, mtval
        csrr    a4, vstart
        sd      a2, 0(s8)
        sd      a3, 8(s8)
        sd      a4, 16(s8)
        addi    s8, s8, 24
        csrw    vstart, zero
        csrr    a2, mepc
        addi    a2, a2, 4
        csrw    mepc, a2
        mret

        SHOW_SUPPORT

        .data
        .balign 64
load_addr:
        .zero   32
store_addr:
        .zero   32

        .balign 64
dram_data:
        .zero   512

        .balign 64
trap_log:
        .zero   128

        KEEP_AREA 3 * 64
