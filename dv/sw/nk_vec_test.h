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

#endif
