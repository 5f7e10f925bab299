/* ==========================================================================
 * vec_fault_resume.S : every vector access kind faults midway and resumes
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Each case runs in U mode against its own guard page, which PMP closes.
   The handler logs mcause, mtval, vstart and the 256 bytes around the
   start of the guard page as they are at the trap, opens the page and
   returns, so the instruction restarts from vstart. */

#define PAGE 4096

        .macro  GUARD case
        la      s1, pages + (2 * \case + 1) * PAGE
        srli    t0, s1, 2
        ori     t0, t0, 0x1ff
        csrw    pmpaddr0, t0
        li      t0, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | PMP_NAPOT
        csrw    pmpcfg0, t0
        .endm

        .macro  USER
        li      t0, MSTATUS_MPP
        csrc    mstatus, t0
        la      t0, 1f
        csrw    mepc, t0
        mret
1:
        .endm

/* cause and vstart that the case trapped with, from the log */
        .macro  CHECK_TRAP case, cause, start
        ld      t0, (\case * 280)(s2)
        NK_EXPECT t0, \cause, 10 + \case
        ld      t0, (\case * 280 + 16)(s2)
        NK_EXPECT t0, \start, 20 + \case
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        la      t0, handler
        csrw    mtvec, t0
        li      t0, -1
        csrw    pmpaddr1, t0
        la      s0, trap_log
        la      s2, trap_log

        /* ------------------------------------------------------------ 1 KiB around every guard start */
        li      t0, 0x0123456789abcdef
        vsetvli t1, x0, e64, m8, tu, mu
        vid.v   v8
        vmul.vx v8, v8, t0
        li      t2, 0x9e3779b97f4a7c15
        la      a2, pages + PAGE - 512
        li      t3, 8
1:      vadd.vx v8, v8, t2
        vse64.v v8, (a2)
        vxor.vx v8, v8, t0
        addi    t4, a2, 512
        vse64.v v8, (t4)
        li      t4, 2 * PAGE
        add     a2, a2, t4
        addi    t3, t3, -1
        bnez    t3, 1b

        /* ------------------------------------------------------------ 0: unit-stride load */
        GUARD   0
        li      t0, 60
        vsetvli zero, t0, e16, m2, tu, mu
        vmv.v.i v8, 0
        addi    a2, s1, -70
        USER
        vle16.v v8, (a2)
        ecall
        SHOW    v8, 2

        /* ------------------------------------------------------------ 1: masked unit-stride store */
        GUARD   1
        li      t0, 50
        vsetvli zero, t0, e32, m4, tu, mu
        vid.v   v8
        vmul.vx v8, v8, t2
        la      t0, mask_bits
        vlm.v   v0, (t0)
        addi    a2, s1, -100
        USER
        vse32.v v8, (a2), v0.t
        ecall

        /* ------------------------------------------------------------ 2: strided load, negative stride */
        GUARD   2
        vsetivli zero, 8, e64, m1, tu, mu
        vmv.v.i v4, 0
        li      a2, PAGE + 40
        add     a2, a2, s1
        li      a3, -24
        USER
        vlse64.v v4, (a2), a3
        ecall
        SHOW    v4

        /* ------------------------------------------------------------ 3: strided byte store */
        GUARD   3
        li      t0, 40
        vsetvli zero, t0, e8, m1, tu, mu
        vid.v   v5
        vadd.vi v5, v5, 7
        addi    a2, s1, -20
        li      a3, 3
        USER
        vsse8.v v5, (a2), a3
        ecall

        /* ------------------------------------------------------------ 4: unordered indexed load */
        /* element 9 is the first in the guard page; later ones point back */
        GUARD   4
        li      t0, 16
        vsetvli zero, t0, e16, m1, tu, mu
        la      t0, offsets16
        vle16.v v6, (t0)
        vsetvli zero, zero, e32, m2, tu, mu
        vmv.v.i v12, 0
        addi    a2, s1, -360
        USER
        vluxei16.v v12, (a2), v6
        ecall
        SHOW    v12, 2

        /* ------------------------------------------------------------ 5: ordered indexed load */
        GUARD   5
        li      t0, 24
        vsetvli zero, t0, e32, m4, tu, mu
        vid.v   v20
        li      t0, 21
        vmul.vx v20, v20, t0
        vsetvli zero, zero, e8, m1, tu, mu
        vmv.v.i v13, -1
        addi    a2, s1, -266
        USER
        vloxei32.v v13, (a2), v20
        ecall
        SHOW    v13

        /* ------------------------------------------------------------ 6: unordered indexed store */
        /* element 9 faults; elements 10 to 15 point below the page and must
           not be written before the restart */
        GUARD   6
        li      t0, 16
        vsetvli zero, t0, e16, m1, tu, mu
        la      t0, offsets16
        vle16.v v6, (t0)
        vsetvli zero, zero, e64, m4, tu, mu
        vzext.vf4 v16, v6
        vadd.vi v16, v16, 8
        vsetvli zero, zero, e16, m1, tu, mu
        vid.v   v14
        vadd.vx v14, v14, t2
        addi    a2, s1, -368
        USER
        vsuxei64.v v14, (a2), v16
        ecall

        /* ------------------------------------------------------------ 7: ordered indexed store, masked */
        /* element 5 is masked off, so the first active one in the page faults */
        GUARD   7
        li      t0, 12
        vsetvli zero, t0, e8, m1, tu, mu
        vid.v   v15
        li      t0, 24
        vmul.vx v15, v15, t0
        la      t0, mask_bits + 8
        vlm.v   v0, (t0)
        vsetvli zero, zero, e64, m2, tu, mu
        vid.v   v18
        vadd.vx v18, v18, t2
        addi    a2, s1, -120
        USER
        vsoxei8.v v18, (a2), v15, v0.t
        ecall

        /* ------------------------------------------------------------ vstart at each trap */
        CHECK_TRAP 0, 5, 35
        CHECK_TRAP 1, 7, 26
        CHECK_TRAP 2, 5, 2
        CHECK_TRAP 3, 7, 7
        CHECK_TRAP 4, 5, 9
        CHECK_TRAP 5, 5, 13
        CHECK_TRAP 6, 7, 9
        CHECK_TRAP 7, 7, 6
        la      a0, trap_log
        li      a1, 8 * 280
        call    show_bytes

        /* ------------------------------------------------------------ memory after the restarts */
        li      s3, 0
2:      slli    t0, s3, 13
        la      a0, pages + PAGE - 512
        add     a0, a0, t0
        li      a1, 1024
        call    show_bytes
        addi    s3, s3, 1
        li      t0, 8
        bne     s3, t0, 2b

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

/* ==========================================================================
 * Handler: log and open on an access fault; ecall returns to M mode
 * ========================================================================== */
        .balign 4
handler:
        csrr    t6, mcause
        li      t5, 8
        beq     t6, t5, user_ecall
        andi    t5, t6, -3
        li      t4, 5
        bne     t5, t4, unexpected
        sd      t6, 0(s0)
        csrr    t6, mtval
        sd      t6, 8(s0)
        csrr    t6, vstart
        sd      t6, 16(s0)
        addi    t5, s1, -128
        addi    t4, s0, 24
        addi    t3, s1, 128
3:      ld      t6, 0(t5)
        sd      t6, 0(t4)
        addi    t5, t5, 8
        addi    t4, t4, 8
        bltu    t5, t3, 3b
        addi    s0, s0, 280
        li      t6, ((PMP_NAPOT | PMP_R | PMP_W | PMP_X) << 8) | PMP_NAPOT | PMP_R | PMP_W
        csrw    pmpcfg0, t6
        mret
unexpected:
        NK_FAIL 9
user_ecall:
        li      t6, MSTATUS_MPP
        csrs    mstatus, t6
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret

        SHOW_SUPPORT

        .data
        .balign 64
mask_bits:
        .dword  0xfffffffffcf7fbff
        .dword  0x0fdf
offsets16:
        .hword  0, 40, 80, 120, 160, 200, 240, 280, 320, 360, 24, 64, 104, 8, 48, 88
        .balign 64
trap_log:
        .zero   8 * 280
        .balign PAGE
pages:
        .zero   17 * PAGE
