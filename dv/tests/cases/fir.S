/* ==========================================================================
 * fir.S : 16-tile int16 FIR from tile memory, with its MAC rate
 * ========================================================================== */
#include "nk_test.h"
#include "fir_golden.inc"

        NK_CONFIG NK_CR_BARRIER_MASK_0, 0xffff
        NK_CONFIG NK_CR_FETCH_EN, 0xffff

/* the taps below are unrolled for this count */
        .if FIR_TAPS != 32
        .error  "fir.S unrolls 32 taps"
        .endif

/* Tile memory of each hart: taps, input samples and outputs. */
#define TAPS_AT    0x0000
#define INPUT_AT   0x1000
#define OUTPUT_AT  0x2000

/* Register use: s0 tile base, s1 input of the current block, s2 its
   outputs, s3 taps, s4 pairs of blocks left, s5 MACs performed and s10 MACs
   per block, s6 and s7 mcycle around the measured blocks, s11 set once a
   block's outputs are waiting to be narrowed. t1 and t3 hold four taps
   each, for alternate groups of four taps, and a0 to a7 the 32 samples
   that follow the block, four to a register. */

/* ==========================================================================
 * One block of 128 outputs into accumulator group \acc (LMUL 8, SEW 32)
 * ========================================================================== */

/* Tap k multiplies its operand x[n + k], held in group k mod 4. An even
   tap slides its operand down by one element into the operand of the odd
   tap after it, on the cross-lane port, shifting in sample 128 + k from
   \sample. An odd tap loads the operand of the even tap after it, and tap
   31 loads tap 0 of the next block, so nk_vlsu and the cross-lane network
   each serve every other tap. A .vx operand is the low 16 bits of its
   register, so \sample and \tap are shifted down after each use, and the
   next four taps are read into \tap_next during the second tap of four. */
        .macro  TAP acc, k, source, next, sample, tap, tap_next
        .if ((\k) % 2) == 1
        .if \k == FIR_TAPS - 1
        addi    t0, s1, 2 * FIR_BLOCK
        .else
        addi    t0, s1, 2 * (\k + 1)
        .endif
        vle16.v \next, (t0)
        .else
        vslide1down.vx \next, \source, \sample
        .if ((\k) % 4) == 0
        srli    \sample, \sample, 32
        .endif
        .endif
        .if \k == 0
        vwmul.vx \acc, \source, \tap
        .else
        vwmacc.vx \acc, \tap, \source
        .endif
        .if ((\k) % 4) != 3
        srli    \tap, \tap, 16
        .endif
        .if ((\k) % 4) == 1
        ld      \tap_next, (8 * ((((\k) + 3) / 4) % 8))(s3)
        .endif
        .endm

/* taps k to k + 3, from v0, with their taps in \tap */
        .macro  TAP4 acc, k, sample, tap, tap_next
        TAP     \acc, \k, v0, v4, \sample, \tap, \tap_next
        TAP     \acc, \k + 1, v4, v8, \sample, \tap, \tap_next
        TAP     \acc, \k + 2, v8, v12, \sample, \tap, \tap_next
        TAP     \acc, \k + 3, v12, v0, \sample, \tap, \tap_next
        .endm

/* The samples are read ahead of the block's loads, because a scalar load
   of bytes that a pending vector load reads waits for it. The previous
   block in \last is narrowed into v4 after tap 1 reads it and stored
   before tap 4 slides into v4 again. */
        .macro  BLOCK acc, last
        .irp    j, 0, 1, 2, 3, 4, 5, 6, 7
        ld      a\j, (2 * FIR_BLOCK + 8 * \j)(s1)
        .endr
        TAP     \acc, 0, v0, v4, a0, t1, t3
        TAP     \acc, 1, v4, v8, a0, t1, t3
        beqz    s11, 1f
        vnclip.wi v4, \last, FIR_SHIFT
1:      TAP     \acc, 2, v8, v12, a0, t1, t3
        TAP     \acc, 3, v12, v0, a0, t1, t3
        beqz    s11, 2f
        vse16.v v4, (s2)
        addi    s2, s2, 2 * FIR_BLOCK
2:      TAP4    \acc, 4, a1, t3, t1
        TAP4    \acc, 8, a2, t1, t3
        TAP4    \acc, 12, a3, t3, t1
        TAP4    \acc, 16, a4, t1, t3
        TAP4    \acc, 20, a5, t3, t1
        TAP4    \acc, 24, a6, t1, t3
        TAP4    \acc, 28, a7, t3, t1
        addi    s1, s1, 2 * FIR_BLOCK
        add     s5, s5, s10
        li      s11, 1
        .endm

        .macro  BARRIER
        fence
        li      t0, NK_CTRL_BASE + NK_HR_ARRIVE_OFFSET
        sw      zero, 0(t0)
        li      t1, MIP_BARRIER
1:      wfi
        csrr    t0, mip
        and     t0, t0, t1
        beqz    t0, 1b
        csrc    mip, t1
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s9, ra
        mv      s8, a0
        li      t0, MIP_BARRIER
        csrs    mie, t0

        /* ------------------------------------------------------------ taps into tile memory */
        slli    s0, s8, 17
        li      t0, NK_SMEM_BASE
        add     s0, s0, t0
        addi    s3, s0, TAPS_AT
        la      t0, fir_taps
        .irp    k, 0, 8, 16, 24, 32, 40, 48, 56
        ld      t1, \k(t0)
        sd      t1, \k(s3)
        .endr

        /* ------------------------------------------------------------ samples, as fir_golden.py builds them */
        li      t3, FIR_BLOCK * FIR_BLOCKS + FIR_TAPS - 1
        li      t0, FIR_BLOCK
        vsetvli zero, t0, e32, m8, tu, mu
        slli    t4, s8, 16
        addi    t4, t4, 1
        li      t5, 0x9e3779b1
        li      t6, 0x85ebca6b
        li      a2, -4096
        li      a3, INPUT_AT
        add     a3, a3, s0
1:      vid.v   v8
        vadd.vx v8, v8, t4
        vmul.vx v8, v8, t5
        vsrl.vi v16, v8, 15
        vxor.vv v8, v8, v16
        vmul.vx v8, v8, t6
        vsrl.vi v8, v8, 19
        vadd.vx v8, v8, a2
        vsetvli zero, zero, e16, m4, tu, mu
        vnsra.wi v16, v8, 0
        vse16.v v16, (a3)
        vsetvli zero, zero, e32, m8, tu, mu
        addi    t4, t4, FIR_BLOCK
        addi    a3, a3, 2 * FIR_BLOCK
        addi    t3, t3, -FIR_BLOCK
        bgtz    t3, 1b

        /* ------------------------------------------------------------ warm-up blocks */
        csrwi   vxrm, 0
        csrwi   vxsat, 0
        li      t0, FIR_BLOCK
        vsetvli zero, t0, e16, m4, tu, mu
        li      s1, INPUT_AT
        add     s1, s1, s0
        li      s2, OUTPUT_AT
        add     s2, s2, s0
        li      s5, 0
        li      s10, FIR_TAPS * FIR_BLOCK
        li      s11, 0
        vle16.v v0, (s1)
        li      s4, (FIR_BLOCKS - FIR_MEASURED) / 2
        call    run_blocks

        /* ------------------------------------------------------------ measured blocks */
        BARRIER
        li      s11, 0
        li      s4, FIR_MEASURED / 2
        call    run_blocks

        /* ------------------------------------------------------------ results against the golden table */
        li      a2, OUTPUT_AT
        add     a2, a2, s0
        li      t3, FIR_BLOCK * FIR_BLOCKS / 4
        li      t0, 0xcbf29ce484222325
        li      t4, 0x100000001b3
3:      ld      t1, 0(a2)
        xor     t0, t0, t1
        mul     t0, t0, t4
        addi    a2, a2, 8
        addi    t3, t3, -1
        bnez    t3, 3b
        la      t1, fir_expected
        slli    t2, s8, 4
        add     t1, t1, t2
        ld      t2, 0(t1)
        bne     t0, t2, bad_result
        csrr    t3, vxsat
        ld      t2, 8(t1)
        bne     t3, t2, bad_saturation

        /* ------------------------------------------------------------ figures for the report */
        la      t1, fir_result
        slli    t2, s8, 5
        add     t1, t1, t2
        sd      s6, 0(t1)
        sd      s7, 8(t1)
        sd      s5, 16(t1)
        sd      t0, 24(t1)
        BARRIER
        bnez    s8, 5f

        /* hart 0 reads every hart's figures back, so they appear in the
           commit log that make fir reads */
        la      a2, fir_result
        li      t3, 16
4:      ld      a3, 0(a2)
        ld      a4, 8(a2)
        ld      a5, 16(a2)
        addi    a2, a2, 32
        addi    t3, t3, -1
        bnez    t3, 4b
5:      mv      ra, s9
        li      a0, 0
        ret

bad_result:
        li      a0, 1
        ret
bad_saturation:
        li      a0, 2
        ret

/* ==========================================================================
 * s4 pairs of blocks between two mcycle reads, one block per accumulator,
 * so that one block's narrowing and store overlap the next block's taps.
 * The warm-up blocks run the same code, so that every line of it is cached
 * when it is measured.
 * ========================================================================== */
        .balign 64
run_blocks:
        ld      t1, 0(s3)
        li      s5, 0
        csrr    s6, mcycle
3:      BLOCK   v16, v24
        BLOCK   v24, v16
        addi    s4, s4, -1
        bnez    s4, 3b

        /* the last block's outputs, then a scalar load that waits for
           their store, and its use for the load */
        vnclip.wi v4, v24, FIR_SHIFT
        vse16.v v4, (s2)
        addi    s2, s2, 2 * FIR_BLOCK
        ld      t0, -8(s2)
        mv      t1, t0
        csrr    s7, mcycle
        ret

        .data
        FIR_GOLDEN_TABLES

        .balign 64
        .globl  fir_result
fir_result:
        .zero   16 * 32
