/* ==========================================================================
 * nk_vec_test.h : shared macros of the vector test programs
 * ========================================================================== */
#ifndef NK_VEC_TEST_H
#define NK_VEC_TEST_H

/* Stores a register group and loads it back into scalar registers, so that
   every byte of the result passes through the retire comparison. */
        .macro  SHOW vreg, regs=1
        la      a0, vec_dump
        .if \regs == 1
        vs1r.v  \vreg, (a0)
        .elseif \regs == 2
        vs2r.v  \vreg, (a0)
        .elseif \regs == 4
        vs4r.v  \vreg, (a0)
        .else
        vs8r.v  \vreg, (a0)
        .endif
        li      a1, 64 * \regs
        call    show_bytes
        .endm

/* Stores a register group into the next slot of the result area, which s11
   walks. Every slot is compared with the model in the final memory check,
   and QEMU compares the registers themselves, so nothing is read back. */
        .macro  KEEP vreg, regs=1
        .if \regs == 1
        vs1r.v  \vreg, (s11)
        .elseif \regs == 2
        vs2r.v  \vreg, (s11)
        .elseif \regs == 4
        vs4r.v  \vreg, (s11)
        .else
        vs8r.v  \vreg, (s11)
        .endif
        addi    s11, s11, 64 * \regs
        .endm

/* A mask register takes a 64-byte slot. vl must be 512 at e8 (e8, m8). */
        .macro  KEEP_MASK vreg
        vsm.v   \vreg, (s11)
        addi    s11, s11, 64
        .endm

        .macro  KEEP_INIT
        la      s11, vec_results
        .endm

/* Fails with code 90 when the slots ran past the area. */
        .macro  KEEP_CHECK
        la      t6, vec_results_end
        bleu    s11, t6, 98764f
        NK_FAIL 90
98764:
        .endm

/* The area starts filled with 0xa5, so that a lost store of a zero result
   still differs from the model. */
        .macro  KEEP_AREA bytes
        .data
        .balign 64
vec_results:
        .fill   \bytes, 1, 0xa5
vec_results_end:
        .text
        .endm

/* Stores all 32 registers into the next four slots, each register in the
   layout of its last write. */
        .macro  KEEP_ALL
        KEEP    v0, 8
        KEEP    v8, 8
        KEEP    v16, 8
        KEEP    v24, 8
        .endm

/* All 32 registers at EEW 64 with pseudo-random words from vid.v and a
   chain of shifts and exclusive ors, the same after every use */
        .macro  RANDOM_VREGS
        vsetvli t0, x0, e64, m8, tu, mu
        li      t1, 0x9e3779b97f4a7c15
        li      t2, 0x2545f4914f6cdd1d
        vid.v   v0
        vmul.vx v0, v0, t1
        vadd.vx v0, v0, t2
        vsrl.vi v8, v0, 29
        vxor.vv v0, v0, v8
        vsll.vi v8, v0, 13
        vxor.vv v8, v8, v0
        vsrl.vi v16, v8, 7
        vxor.vv v16, v16, v8
        vsll.vi v24, v16, 17
        vxor.vv v24, v24, v16
        .endm

/* v0 as a mask of about half its bits, written in the mask layout */
        .macro  RANDOM_MASK
        vsetvli t0, x0, e8, m8, tu, mu
        li      t1, 0x80
        vmsltu.vx v0, v24, t1
        .endm

/* Fills a register group with a pattern from vid.v: i * mult + add. */
        .macro  PATTERN vreg, mult, add
        vid.v   \vreg
        li      t5, \mult
        vmul.vx \vreg, \vreg, t5
        li      t5, \add
        vadd.vx \vreg, \vreg, t5
        .endm

        .macro  SHOW_SUPPORT
show_bytes:
        ld      t0, 0(a0)
        ld      t1, 8(a0)
        ld      t2, 16(a0)
        ld      t3, 24(a0)
        ld      t4, 32(a0)
        ld      t5, 40(a0)
        ld      t6, 48(a0)
        ld      t0, 56(a0)
        addi    a0, a0, 64
        addi    a1, a1, -64
        bnez    a1, show_bytes
        ret

        .data
        .balign 64
vec_dump:
        .zero   512
        .text
        .endm

/* vstart for the next vector instruction */
        .macro  START count
        li      t1, \count
        csrw    vstart, t1
        .endm

/* the instruction masked by v0 when masked is 1 */
        .macro  OPM masked, text:vararg
        .if     \masked
        \text, v0.t
        .else
        \text
        .endif
        .endm

/* PAIR over every SEW and LMUL, each SEW and each LMUL meeting all four
   tail and mask policies, vxrm stepping with the pair and the masked half
   swapping. The program defines PAIR sew, lmul, tail, mask, rm, m. */
        .macro  PAIR_SQUARE
        PAIR    8, 1, tu, mu, 0, 0
        PAIR    8, 2, ta, mu, 1, 1
        PAIR    8, 4, tu, ma, 2, 0
        PAIR    8, 8, ta, ma, 3, 1
        PAIR    16, 1, ta, mu, 2, 1
        PAIR    16, 2, tu, ma, 3, 0
        PAIR    16, 4, ta, ma, 0, 1
        PAIR    16, 8, tu, mu, 1, 0
        PAIR    32, 1, tu, ma, 1, 0
        PAIR    32, 2, ta, ma, 0, 1
        PAIR    32, 4, tu, mu, 3, 0
        PAIR    32, 8, ta, mu, 2, 1
        PAIR    64, 1, ta, ma, 3, 1
        PAIR    64, 2, tu, mu, 2, 0
        PAIR    64, 4, ta, mu, 1, 1
        PAIR    64, 8, tu, ma, 0, 0
        .endm

#endif
