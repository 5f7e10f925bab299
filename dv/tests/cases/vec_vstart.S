/* ==========================================================================
 * vec_vstart.S : every instruction group entered with a nonzero vstart
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Elements below vstart must stay as they were, vstart must read zero
   afterwards, and a start at or past vl changes nothing. Reductions and the
   mask scans (viota.m, vcpop.m, vfirst.m, vmsbf.m) need vstart zero and
   raise an illegal-instruction exception otherwise. */

        .macro  FRESH sew, lmul
        vsetvli t0, x0, e64, m8, tu, mu
        vmv.v.x v24, s1
        vsetvli zero, s4, e\sew, m\lmul, tu, mu
        .endm

/* one instruction started at element \start */
        .macro  AT sew, lmul, start, regs, text:vararg
        FRESH   \sew, \lmul
        li      t1, \start
        csrw    vstart, t1
        \text
        csrr    a6, vstart
        bnez    a6, vstart_left
        KEEP    v24, \regs
        .endm

/* the same for a mask result in v1, stored with vsm.v so that no mask
   register is read as data */
        .macro  ATMASK sew, lmul, start, text:vararg
        vsetvli t0, x0, e8, m8, tu, mu
        vmv.v.x v24, s1
        vmsne.vi v1, v24, 0
        vmxor.mm v1, v1, v0
        vsetvli zero, s4, e\sew, m\lmul, tu, mu
        li      t1, \start
        csrw    vstart, t1
        \text
        csrr    a6, vstart
        bnez    a6, vstart_left
        vsetvli t0, x0, e8, m8, tu, mu
        KEEP_MASK v1
        vsetvli zero, s4, e\sew, m\lmul, tu, mu
        .endm

        .macro  ILLEGAL start, text:vararg
        li      s10, -1
        li      t1, \start
        csrw    vstart, t1
        \text
        NK_EXPECT s10, 2, 3
        .endm

        .macro  SUITE sew, lmul, start
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        addi    s4, t0, -3
        vsetvli zero, s4, e\sew, m\lmul, tu, mu

        /* arithmetic */
        AT      \sew, \lmul, \start, \lmul, vadd.vv v24, v8, v16
        AT      \sew, \lmul, \start, \lmul, vsub.vx v24, v8, s2, v0.t
        AT      \sew, \lmul, \start, \lmul, vmacc.vv v24, v8, v16
        AT      \sew, \lmul, \start, \lmul, vdivu.vv v24, v16, v8, v0.t
        AT      \sew, \lmul, \start, \lmul, vsaddu.vx v24, v8, s2
        AT      \sew, \lmul, \start, \lmul, vssra.vi v24, v8, 3, v0.t
        AT      \sew, \lmul, \start, \lmul, vmerge.vvm v24, v8, v16, v0
        AT      \sew, \lmul, \start, \lmul, vadc.vvm v24, v8, v16, v0
        AT      \sew, \lmul, \start, \lmul, vmv.v.x v24, s3
        AT      \sew, \lmul, \start, \lmul, vid.v v24
        AT      \sew, \lmul, \start, \lmul, vid.v v24, v0.t
        ATMASK  \sew, \lmul, \start, vmsltu.vv v1, v8, v16
        ATMASK  \sew, \lmul, \start, vmadc.vvm v1, v8, v16, v0
        ATMASK  \sew, \lmul, \start, vmand.mm v1, v0, v2
        AT      \sew, \lmul, \start, \lmul, vmv.s.x v24, s2
        AT      \sew, \lmul, \start, \lmul, vmv\lmul\()r.v v24, v16
        .if \sew >= 16
        AT      \sew, \lmul, \start, \lmul, vsext.vf2 v24, v16
        .endif
        .if \sew < 64 && \lmul < 8
        AT      \sew, \lmul, \start, 2*\lmul, vwmacc.vx v24, s2, v8, v0.t
        AT      \sew, \lmul, \start, 2*\lmul, vwsubu.wv v24, v8, v16
        AT      \sew, \lmul, \start, \lmul, vnclip.wi v24, v8, 3
        .endif

        /* slides */
        AT      \sew, \lmul, \start, \lmul, vslideup.vi v24, v8, 2
        AT      \sew, \lmul, \start, \lmul, vslideup.vx v24, v16, s5, v0.t
        AT      \sew, \lmul, \start, \lmul, vslidedown.vi v24, v8, 3
        AT      \sew, \lmul, \start, \lmul, vslide1up.vx v24, v8, s2
        AT      \sew, \lmul, \start, \lmul, vslide1down.vx v24, v16, s3, v0.t

        /* loads and stores of every kind */
        AT      \sew, \lmul, \start, \lmul, vle\sew\().v v24, (a2)
        AT      \sew, \lmul, \start, \lmul, vlse\sew\().v v24, (a2), s6, v0.t
        AT      \sew, \lmul, \start, \lmul, vluxei8.v v24, (a2), v4
        AT      \sew, \lmul, \start, \lmul, vl\lmul\()re\sew\().v v24, (a2)
        ATMASK  \sew, \lmul, \start, vlm.v v1, (a2)
        FRESH   \sew, \lmul
        li      t1, \start
        csrw    vstart, t1
        vse\sew\().v v24, (a3)
        csrw    vstart, t1
        vsse\sew\().v v8, (a3), s6, v0.t
        csrw    vstart, t1
        vsoxei8.v v16, (a3), v4, v0.t
        li      t1, \start % 64
        csrw    vstart, t1
        vs1r.v  v8, (a3)
        addi    a3, a3, 512

        /* need vstart zero */
        ILLEGAL \start, vredsum.vs v24, v8, v16
        ILLEGAL \start, vcpop.m a5, v2
        ILLEGAL \start, vfirst.m a5, v2
        ILLEGAL \start, viota.m v24, v2
        ILLEGAL \start, vmsbf.m v1, v2
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        la      t0, handler
        csrw    mtvec, t0
        KEEP_INIT

        /* ------------------------------------------------------------ operands */
        la      a2, operands
        li      t0, 0x2545f4914f6cdd1d
        li      t1, 0x5851f42d4c957f2d
        li      t2, 0x14057b7ef767814f
        li      t3, 192
1:      mul     t0, t0, t1
        add     t0, t0, t2
        sd      t0, 0(a2)
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 1b
        la      a2, operands
        vl8re64.v v8, (a2)
        addi    a2, a2, 512
        vl8re64.v v16, (a2)
        addi    a2, a2, 512
        vsetvli t0, x0, e8, m8, tu, mu
        vlm.v   v0, (a2)
        vmsltu.vv v2, v8, v16

        /* byte offsets for the indexed accesses, no two alike */
        vsetvli t0, x0, e8, m4, tu, mu
        vid.v   v4
        li      t1, 3
        vmul.vx v4, v4, t1
        vsetvli t0, x0, e8, m1, tu, mu
        vand.vi v4, v4, -8

        li      s1, 0x5a5a5a5a5a5a5a5a
        li      s2, 0x80000000fffe0011
        li      s3, 0xfffffffffffffff9
        li      s5, 5
        li      s6, -24
        la      a2, operands + 512
        la      a3, stored

        /* ------------------------------------------------------------ starts inside and past vl */
        /* QEMU aborts on a whole-register access entered with vstart at or
           past its element count, so every start stays below that. */
        SUITE   8, 1, 5
        SUITE   16, 2, 9
        SUITE   32, 4, 17
        SUITE   64, 8, 3
        SUITE   16, 1, 29
        SUITE   32, 8, 126
        SUITE   64, 2, 13

        /* ------------------------------------------------------------ everything stored */
        la      a0, stored
        li      a1, 7 * 512
        call    show_bytes
        KEEP_CHECK

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

vstart_left:
        NK_FAIL 2

/* An expected illegal instruction (s10 = -1) is skipped with vstart
   cleared; any other trap fails. */
        .balign 4
handler:
        li      t6, -1
        bne     s10, t6, 1f
        csrr    s10, mcause
        li      t6, 2
        bne     s10, t6, 1f
        csrr    s9, vstart
        csrw    vstart, zero
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
1:      NK_FAIL 4

        SHOW_SUPPORT
        KEEP_AREA 49152

        .data
        .balign 64
operands:
        .zero   1536
stored:
        .zero   7 * 512
