/* ==========================================================================
 * vec_scalar_word.S : narrow scalar loads at a remote store's range ends
 * ========================================================================== */
#include "nk_test.h"

#define NEAR      (NK_SMEM_BASE + 5 * NK_SMEM_TILE_SIZE + 0x6000)
#define FAR       (NK_SMEM_BASE + 15 * NK_SMEM_TILE_SIZE + 0x6000)

/* The unit-stride store writes bytes 67 to 180 of a 256-byte area, so its
   range starts at byte 3 of a word and ends at byte 4 of one, and each end
   lies in a different 64-byte request. Element i of the n-th store to an
   area holds i + 2 + n, and every other byte keeps the fill 0xff. */
#define FIRST     67
#define LAST      180
#define BYTES     (LAST - FIRST + 1)

        .set    fresh, 0
        .set    checks, 0

/* A fresh store, then one load of the given size at the given offset. The
   expected value is built here from the pattern above, byte by byte, and
   sign-extended for a signed load. */
        .macro  STORE_THEN load, size, signed, offset
        .set    fresh, fresh + 1
        .set    checks, checks + 1
        vadd.vi v4, v4, 1
        vse8.v  v4, (s1)
        \load   t0, \offset(s0)
        add     s4, s4, t0

        .set    expect, 0
        .set    index, 0
        .rept   \size
        .set    value, 0xff
        .if     \offset + index >= FIRST
        .if     \offset + index <= LAST
        .set    value, (\offset + index - FIRST + 2 + fresh) & 0xff
        .endif
        .endif
        .set    expect, expect | (value << (8 * index))
        .set    index, index + 1
        .endr
        .if     \signed
        .if     expect >> (8 * \size - 1)
        .set    expect, expect - (1 << (8 * \size))
        .endif
        .endif
        NK_EXPECT t0, expect, checks
        .endm

/* Word, half-word and byte loads inside each end of the range, across it
   and just outside it, in the same word and in the next one. */
        .macro  END_LOADS
        STORE_THEN lw,  4, 1, 60
        STORE_THEN lwu, 4, 0, 64
        STORE_THEN lw,  4, 1, 68
        STORE_THEN lh,  2, 1, 64
        STORE_THEN lhu, 2, 0, 66
        STORE_THEN lh,  2, 1, 68
        STORE_THEN lb,  1, 1, 66
        STORE_THEN lbu, 1, 0, 67
        STORE_THEN lb,  1, 1, 68

        STORE_THEN lw,  4, 1, 176
        STORE_THEN lwu, 4, 0, 180
        STORE_THEN lw,  4, 1, 184
        STORE_THEN lh,  2, 1, 178
        STORE_THEN lhu, 2, 0, 180
        STORE_THEN lh,  2, 1, 182
        STORE_THEN lb,  1, 1, 179
        STORE_THEN lbu, 1, 0, 180
        STORE_THEN lb,  1, 1, 181
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s4, 0

        .irp    area, NEAR, FAR
        /* ------------------------------------------------------------ known contents */
        li      s0, \area
        addi    s1, s0, FIRST
        vsetvli t0, zero, e8, m4, tu, mu
        vmv.v.i v8, -1
        vse8.v  v8, (s0)
        fence

        /* ------------------------------------------------------------ store pattern */
        .set    fresh, 0
        li      t0, BYTES
        vsetvli zero, t0, e8, m2, tu, mu
        vid.v   v4
        vadd.vi v4, v4, 2
        END_LOADS
        fence
        .endr

        /* ------------------------------------------------------------ final words pass the retire comparison */
        li      a0, NEAR
        li      a1, FAR
        .irp    base, a0, a1
        ld      t1, 56(\base)
        ld      t2, 64(\base)
        ld      t3, 176(\base)
        ld      t4, 184(\base)
        add     s4, s4, t1
        add     s4, s4, t2
        add     s4, s4, t3
        add     s4, s4, t4
        .endr
        li      a0, 0
        ret
