/* ==========================================================================
 * vec_misaligned.S : an element misaligned midway traps and resumes
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* The handler logs mcause, mtval and vstart, then adds the correction in
   s5 to the register that s4 names (0 the base a2, 1 the stride a3) and
   returns, so the instruction restarts from vstart with aligned elements. */

        .macro  CHECK_TRAP entry, cause, start
        ld      t0, (\entry * 24)(s2)
        NK_EXPECT t0, \cause, 10 + \entry
        ld      t0, (\entry * 24 + 16)(s2)
        NK_EXPECT t0, \start, 20 + \entry
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        la      t0, handler
        csrw    mtvec, t0
        la      s0, trap_log
        la      s2, trap_log

        la      t0, data
        li      t1, 0x0706050403020100
        li      t2, 0x0808080808080808
        li      t3, 128
1:      sd      t1, 0(t0)
        add     t1, t1, t2
        addi    t0, t0, 8
        addi    t3, t3, -1
        bnez    t3, 1b

        /* ------------------------------------------------------------ strided load, stride 12 then 6 */
        /* element 1 is the first at an address that is not a multiple of 8 */
        li      t0, 10
        vsetvli zero, t0, e64, m1, tu, mu
        vmv.v.i v8, 0
        la      a2, data
        li      a3, 12
        li      s4, 1
        li      s5, 4
        vlse64.v v8, (a2), a3
        SHOW    v8

        /* ------------------------------------------------------------ unit-stride store from an odd base */
        li      t0, 40
        vsetvli zero, t0, e16, m1, tu, mu
        vid.v   v9
        la      a2, target + 1
        li      s4, 0
        li      s5, 1
        vse16.v v9, (a2)

        /* ------------------------------------------------------------ indexed store, misaligned from element 7 on */
        li      t0, 16
        vsetvli zero, t0, e32, m2, tu, mu
        vid.v   v10
        vsll.vi v10, v10, 3
        la      t0, mask_bits
        vlm.v   v0, (t0)
        vadd.vi v10, v10, 2, v0.t
        vid.v   v12
        vadd.vx v12, v12, t1
        la      a2, target + 256
        li      s4, 0
        li      s5, 2
        vsoxei32.v v12, (a2), v10

        /* ------------------------------------------------------------ the log and memory */
        CHECK_TRAP 0, 4, 1
        CHECK_TRAP 1, 6, 0
        CHECK_TRAP 2, 6, 7
        la      a0, trap_log
        li      a1, 128
        call    show_bytes
        la      a0, target
        li      a1, 512
        call    show_bytes

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        .balign 4
handler:
        csrr    t6, mcause
        sd      t6, 0(s0)
        andi    t6, t6, -3
        li      t5, 4
        bne     t6, t5, 3f
        csrr    t6, mtval
        sd      t6, 8(s0)
        csrr    t6, vstart
        sd      t6, 16(s0)
        addi    s0, s0, 24
        beqz    s4, 2f
        add     a3, a3, s5
        mret
2:      add     a2, a2, s5
        mret
3:      NK_FAIL 9

        SHOW_SUPPORT

        .data
        .balign 64
mask_bits:
        .dword  0xff80
trap_log:
        .zero   128
data:   .zero   1024
target: .zero   512
