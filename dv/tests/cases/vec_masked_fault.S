/* ==========================================================================
 * vec_masked_fault.S : masked-off elements in a closed page do not fault
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every access below has active elements before a guard page that PMP
   closes to U mode and only masked-off elements inside it, so none may
   trap. Any trap other than the closing ecall fails the program. */

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        la      t0, handler
        csrw    mtvec, t0

        /* ------------------------------------------------------------ data and the guard */
        la      a2, below
        li      t0, 0x1122334455667788
        li      t1, 0x0f0e0d0c0b0a0908
        li      t2, 64
1:      sd      t0, 0(a2)
        add     t0, t0, t1
        addi    a2, a2, 8
        addi    t2, t2, -1
        bnez    t2, 1b
        la      s1, guard
        srli    t0, s1, 2
        ori     t0, t0, 0x1ff
        csrw    pmpaddr0, t0
        li      t0, -1
        csrw    pmpaddr1, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | PMP_NAPOT
        csrw    pmpcfg0, t0

        /* masks: the first 16 elements active */
        li      t0, 64
        vsetvli zero, t0, e8, m4, tu, mu
        la      t0, mask_bits
        vlm.v   v0, (t0)

        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, user
        csrw    mepc, t0
        mret

user:
        /* ------------------------------------------------------------ unit-stride */
        li      t0, 32
        vsetvli zero, t0, e32, m2, tu, mu
        vmv.v.i v8, -3
        addi    a2, s1, -64
        vle32.v v8, (a2), v0.t
        vid.v   v10
        addi    a3, s1, -64
        vse32.v v10, (a3), v0.t

        /* ------------------------------------------------------------ strided */
        li      t0, 24
        vsetvli zero, t0, e64, m4, tu, mu
        vmv.v.i v12, -5
        addi    a2, s1, -128
        li      a4, 8
        vlse64.v v12, (a2), a4, v0.t
        vid.v   v16
        vsse64.v v16, (a2), a4, v0.t

        /* ------------------------------------------------------------ indexed, every index in the page masked off */
        li      t0, 20
        vsetvli zero, t0, e16, m1, tu, mu
        vid.v   v4
        vsll.vi v4, v4, 3
        vmv.v.i v5, -7
        addi    a2, s1, -128
        vluxei16.v v5, (a2), v4, v0.t
        vsoxei16.v v4, (a2), v4, v0.t
        vloxei16.v v6, (a2), v4, v0.t

        ecall

        /* ------------------------------------------------------------ back in M mode */
        SHOW    v8, 2
        SHOW    v12, 4
        SHOW    v5
        la      a0, below
        li      a1, 512
        call    show_bytes
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        .balign 4
handler:
        csrr    t6, mcause
        li      t5, 8
        bne     t6, t5, 2f
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
2:      NK_FAIL 1

        SHOW_SUPPORT

        .data
        .balign 64
mask_bits:
        .dword  0xffff
        .balign 4096
        .zero   3584
below:  .zero   512
guard:  .zero   4096
