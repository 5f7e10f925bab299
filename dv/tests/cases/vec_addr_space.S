/* ==========================================================================
 * vec_addr_space.S : vector elements against the space, windows and PMP
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Hart 0 runs in partition 1, which opens the program's DRAM, the first four
   pages of tile 0 and the last page of the 40-bit space. Every trap is
   logged as mcause, mtval and vstart in trap_log and the instruction is
   skipped; an ecall from U mode returns to M mode. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm

#define TILE0     0x10000000
#define SPACE_TOP 0x10000000000

        WINDOW(1, 0, 0x80000, 0x80eff, 7)
        WINDOW(1, 1, 0x10000, 0x10003, 3)
        WINDOW(1, 2, 0xfffffff, 0xfffffff, 3)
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
        PATTERN v16, 3, 0x21
        li      t1, TILE0 + 0x3000
        vse8.v  v16, (t1)
        li      t1, TILE0 + 0x1e00
        vse8.v  v16, (t1)
        li      t1, TILE0 + 0x3e00
        vse8.v  v16, (t1)
        li      t1, SPACE_TOP - 512
        vse8.v  v16, (t1)

        /* ------------------------------------------------------------ unit-stride to the end of the space */
        /* elements 0 to 31 lie in the last page, element 32 at 2^40 */
        li      t0, 64
        vsetvli zero, t0, e8, m1, tu, mu
        vmv.v.i v8, 0
        li      t1, SPACE_TOP - 32
        vle8.v  v8, (t1)
        KEEP    v8

        /* ------------------------------------------------------------ strided into a closed page */
        vsetivli zero, 4, e64, m1, tu, mu
        vmv.v.i v8, 0
        li      t1, TILE0 + 0x3ff0
        li      t2, 8
        vlse64.v v8, (t1), t2
        KEEP    v8

        /* ------------------------------------------------------------ indexed store, index order against address order */
        /* element 1 is in the closed page; element 3 wraps back below the base */
        la      t1, index_window
        vle64.v v6, (t1)
        PATTERN v9, 0x10001, 0x300
        li      t1, TILE0 + 0x3000
        vsuxei64.v v9, (t1), v6

        /* ------------------------------------------------------------ PMP in U mode */
        /* entry 0 is the lower bound of entry 1, which opens the first 8 KiB
           of tile 0; entry 2 opens the program's 16 MiB of DRAM */
        li      t0, TILE0 >> 2
        csrw    pmpaddr0, t0
        li      t0, (TILE0 + 0x2000) >> 2
        csrw    pmpaddr1, t0
        li      t0, (0x80000000 + 0x7fffff) >> 2
        csrw    pmpaddr2, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 16) | ((PMP_TOR | PMP_R | PMP_W) << 8)
        csrw    pmpcfg0, t0
        la      t1, index_pmp
        vle64.v v6, (t1)
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user
        csrw    mepc, t0
        mret
user:
        vmv.v.i v8, 0
        li      t1, TILE0 + 0x1ff0
        vluxei64.v v8, (t1), v6
        KEEP    v8
        ecall

        /* ------------------------------------------------------------ results */
        la      t0, trap_log
        sub     t0, s8, t0
        NK_EXPECT t0, 5 * 24, 1
        la      a0, trap_log
        li      a1, 128
        call    show_bytes
        li      a0, TILE0 + 0x3000
        li      a1, 64
        call    show_bytes
        li      a0, TILE0 + 0x3fc0
        li      a1, 64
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
        li      a5, 8
        bne     a2, a5, 1f
        li      a5, MSTATUS_MPP
        csrs    mstatus, a5
1:      csrr    a2, mepc
        addi    a2, a2, 4
        csrw    mepc, a2
        mret

        SHOW_SUPPORT

        .data
        .balign 64
/* offsets from tile 0 + 0x3000 */
index_window:
        .dword  0, 0x1000, 8, -8
/* offsets from tile 0 + 0x1ff0; element 2 is the first byte past entry 1 */
index_pmp:
        .dword  0, 8, 16, -16

        .balign 64
trap_log:
        .zero   128

        KEEP_AREA 256
