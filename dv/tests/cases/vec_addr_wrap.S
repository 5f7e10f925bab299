/* ==========================================================================
 * vec_addr_wrap.S : strided and indexed addresses modulo 2^64
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every trap is logged as mcause, mtval and vstart in trap_log. With s7
   set, the handler reloads the index register from s6 and resumes the
   instruction from vstart; otherwise it skips the instruction. The handler
   uses a2 to a6 only, since a resumed instruction still needs its base. */

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        la      t0, handler
        csrw    mtvec, t0
        la      s8, trap_log
        li      s7, 0
        KEEP_INIT
        la      s0, area
        li      s1, 1
        slli    s1, s1, 63

        /* ------------------------------------------------------------ area contents */
        vsetvli t0, zero, e64, m8, tu, mu
        PATTERN v16, 0x0001000100010001, 0x55
        vse64.v v16, (s0)
        addi    t1, s0, 512
        vse64.v v16, (t1)

        /* ------------------------------------------------------------ large negative strides */
        vsetivli zero, 4, e64, m1, tu, mu
        addi    t1, s0, 1008
        li      t2, -328
        vlse64.v v8, (t1), t2
        KEEP    v8
        vmv.v.i v8, 0
        li      t2, -1
        slli    t2, t2, 40
        vlse64.v v8, (s0), t2
        KEEP    v8
        PATTERN v9, 3, 0x700
        addi    t1, s0, 64
        vsse64.v v9, (t1), s1
        li      t2, 1
        slli    t2, t2, 41
        neg     t2, t2
        addi    t1, s0, 128
        vsse64.v v9, (t1), t2

        /* ------------------------------------------------------------ indices at EEW 64 with the top bit set */
        vsetivli zero, 8, e64, m1, tu, mu
        la      t1, index_wrap
        vle64.v v6, (t1)
        addi    t1, s0, 512
        vmv.v.i v8, 0
        vluxei64.v v8, (t1), v6
        KEEP    v8
        PATTERN v9, 7, 0xb00
        addi    t1, s0, 768
        vsoxei64.v v9, (t1), v6

        /* ------------------------------------------------------------ faulting index, skipped */
        la      t1, index_fault
        vle64.v v6, (t1)
        addi    t1, s0, 512
        vmv.v.i v8, 0
        vloxei64.v v8, (t1), v6
        KEEP    v8
        PATTERN v9, 9, 0xd00
        addi    t1, s0, 640
        vsuxei64.v v9, (t1), v6

        /* ------------------------------------------------------------ faulting index, repaired and resumed */
        la      t1, index_fault
        vle64.v v6, (t1)
        la      s6, index_wrap
        li      s7, 1
        PATTERN v9, 11, 0xf00
        addi    t1, s0, 512
        vsuxei64.v v9, (t1), v6
        NK_EXPECT s7, 0, 1

        /* ------------------------------------------------------------ strides that wrap to the base */
        /* Element 2 of a stride of 2^63, and element 4 of a stride of 2^62,
           are the base again modulo 2^64; the elements between are masked
           off. */
        vsetivli zero, 3, e64, m1, tu, mu
        li      t0, 5
        vmv.s.x v0, t0
        vmv.v.i v8, -1
        addi    t1, s0, 200
        vlse64.v v8, (t1), s1, v0.t
        KEEP    v8
        vsetivli zero, 5, e64, m1, tu, mu
        li      t0, 0x11
        vmv.s.x v0, t0
        vmv.v.i v8, -1
        srli    t2, s1, 1
        addi    t1, s0, 208
        vlse64.v v8, (t1), t2, v0.t
        KEEP    v8
        li      t0, 0x10
        vmv.s.x v0, t0
        PATTERN v9, 5, 0x900
        addi    t1, s0, 256
        vsse64.v v9, (t1), t2, v0.t

        /* ------------------------------------------------------------ results */
        csrr    t0, vstart
        NK_EXPECT t0, 0, 2
        la      t0, trap_log
        sub     t0, s8, t0
        NK_EXPECT t0, 6 * 24, 3
        la      a0, trap_log
        li      a1, 192
        call    show_bytes
        mv      a0, s0
        li      a1, 1024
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
        beqz    s7, 1f

        /* the index register is written with vstart at zero, then vl, vtype
           and vstart are put back, vstart last since vsetvl clears it */
        csrr    a5, vl
        csrr    a6, vtype
        csrw    vstart, zero
        vsetivli zero, 8, e64, m1, tu, mu
        vle64.v v6, (s6)
        vsetvl  zero, a5, a6
        csrw    vstart, a4
        li      s7, 0
        mret
1:      csrw    vstart, zero
        csrr    a2, mepc
        addi    a2, a2, 4
        csrw    mepc, a2
        mret

        SHOW_SUPPORT

        .data
        .balign 64
/* offsets from area + 512 or + 768, modulo 2^64 */
index_wrap:
        .dword  0, -8, -64, -512, 8, 200, -256, 120
/* element 5 leaves the address space */
index_fault:
        .dword  16, -16, 24, -24, 32, 0x8000000000000000, 40, -40

        .balign 64
area:
        .zero   1024
trap_log:
        .zero   192

        KEEP_AREA 1024
