/* ==========================================================================
 * vec_ord_flag.S : vector data, FENCE and a flag, read by scalar loads
 * ========================================================================== */
#include "nk_test.h"

        NK_CONFIG NK_CR_FETCH_EN, 0x41

#define READER    6
#define ROUNDS    4
#define TILE(t)   (NK_SMEM_BASE + (t) * NK_SMEM_TILE_SIZE)
#define FLAG_W    (TILE(0) + 0x6000)
#define FLAG_R    (TILE(READER) + 0x6000)
#define ACK       (TILE(0) + 0x6040)

/* Hart 0 writes each round's data with vector stores, orders them with
   FENCE and raises a flag, scalar or vector, then waits for hart 6's
   acknowledgment. Hart 6 waits for the flag and reads every element back
   with scalar loads. Element i of a round holds id << 24 | round << 16 | i
   (kinds 0, 1, 2 and 4) or id << 12 | round << 8 | i (kind 3, e16). The
   kinds are: 0 vse32.v, 1 vsse64.v with a stride of 24, 2 vsuxei32.v over
   a permutation, 3 vse16.v of 64 bytes, 4 vse64.v then vse64.v of the odd
   elements with bit 15 set. */
        .macro  VARIANT id, data, flag, kind, vector, order
        li      s5, \id
        .ifc    \data, dram_data
        la      s6, dram_data
        .else
        .ifc    \data, dram_high
        la      s6, dram_data + 256
        .else
        li      s6, \data
        .endif
        .endif
        li      s7, \flag
        bnez    s10, 8f
        WRITER  \kind, \vector, \order
        j       9f
8:      READ    \kind
9:
        .endm

/* ==========================================================================
 * Writer, hart 0
 * ========================================================================== */
        .macro  WRITER kind, vector, order
        li      s3, 1
1:      TAG     \kind
        STORE   \kind
        fence   \order, \order
        slli    t4, s5, 8
        or      t4, t4, s3
        .if     \vector
        vsetivli zero, 1, e64, m1, tu, mu
        vmv.s.x v16, t4
        vse64.v v16, (s7)
        .else
        sd      t4, 0(s7)
        .endif

        /* acknowledgment */
2:      ld      t5, 0(s9)
        bne     t5, t4, 2b
        addi    s3, s3, 1
        li      t6, ROUNDS
        bleu    s3, t6, 1b
        .endm

/* t2 = the round's tag */
        .macro  TAG kind
        .if     \kind == 3
        slli    t2, s5, 12
        slli    t1, s3, 8
        .else
        slli    t2, s5, 24
        slli    t1, s3, 16
        .endif
        or      t2, t2, t1
        .endm

        .macro  STORE kind
        .if     \kind == 0
        vsetivli zero, 16, e32, m1, tu, mu
        vid.v   v8
        vadd.vx v8, v8, t2
        vse32.v v8, (s6)
        .elseif \kind == 1
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v8
        vadd.vx v8, v8, t2
        li      t3, 24
        vsse64.v v8, (s6), t3
        .elseif \kind == 2
        vsetivli zero, 16, e32, m1, tu, mu
        la      t3, offsets
        vle32.v v9, (t3)
        vid.v   v8
        vadd.vx v8, v8, t2
        vsuxei32.v v8, (s6), v9
        .elseif \kind == 3
        li      t3, 32
        vsetvli zero, t3, e16, m1, tu, mu
        vid.v   v8
        vadd.vx v8, v8, t2
        vse16.v v8, (s6)
        .else
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v8
        vadd.vx v8, v8, t2
        vse64.v v8, (s6)
        li      t3, 0x8000
        vor.vx  v8, v8, t3
        li      t3, 0xaa
        vsetivli zero, 1, e8, m1, tu, mu
        vmv.s.x v0, t3
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v8, (s6), v0.t
        .endif
        .endm

/* ==========================================================================
 * Reader, hart 6
 * ========================================================================== */
        .macro  READ kind
        li      s3, 1
1:      slli    t4, s5, 8
        or      t4, t4, s3
2:      ld      t5, 0(s7)
        bne     t5, t4, 2b
        fence   r, r
        TAG     \kind
        CHECK   \kind
        fence   rw, rw
        sd      t4, 0(s9)
        addi    s3, s3, 1
        li      t6, ROUNDS
        bleu    s3, t6, 1b
        .endm

/* Every element with a scalar load: a1 walks the elements, a2 counts them */
        .macro  CHECK kind
        mv      a1, s6
        li      a2, 0
        la      a4, offsets
3:
        .if     \kind == 0
        lw      t5, 0(a1)
        addi    a1, a1, 4
        li      a5, 16
        .elseif \kind == 1
        ld      t5, 0(a1)
        addi    a1, a1, 24
        li      a5, 8
        .elseif \kind == 2
        lw      t3, 0(a4)
        addi    a4, a4, 4
        add     t3, t3, s6
        lwu     t5, 0(t3)
        li      a5, 16
        .elseif \kind == 3
        lhu     t5, 0(a1)
        addi    a1, a1, 2
        li      a5, 32
        .else
        ld      t5, 0(a1)
        addi    a1, a1, 8
        li      a5, 8
        andi    t3, a2, 1
        slli    t3, t3, 15
        xor     t5, t5, t3
        .endif
        or      t3, t2, a2
        bne     t5, t3, stale
        addi    a2, a2, 1
        bltu    a2, a5, 3b
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, ra
        li      s9, ACK
        li      t0, READER
        sub     s10, a0, t0
        seqz    s10, s10
        bnez    s10, 1f
        li      t0, FLAG_W
        sd      zero, 0(t0)
        sd      zero, 0(s9)
        li      t0, FLAG_R
        sd      zero, 0(t0)
1:
        /* ------------------------------------------------------------ data, flag and order */
        VARIANT 1, TILE(0) + 0x7000, FLAG_R, 0, 0, w
        VARIANT 2, TILE(READER) + 0x7000, FLAG_W, 1, 1, rw
        VARIANT 3, TILE(11) + 0x7000, FLAG_R, 2, 1, w
        VARIANT 4, dram_data, FLAG_W, 0, 0, rw
        VARIANT 5, TILE(3) - 32, FLAG_R, 3, 0, w
        VARIANT 6, TILE(1) - 24, FLAG_R, 3, 1, w
        VARIANT 7, TILE(READER) + 0x7100, FLAG_W, 4, 0, w
        VARIANT 8, TILE(READER) - 40, FLAG_W, 3, 0, rw
        VARIANT 9, dram_high, FLAG_R, 2, 1, w
        VARIANT 10, TILE(13) + 0x7000, FLAG_W, 4, 1, rw

        mv      ra, s11
        li      a0, 0
        ret

stale:
        addi    a0, s5, 16
        j       nk_exit

        .data
        .balign 64
/* e32 byte offsets, a permutation of the 16 words of a 64-byte block */
offsets:
        .word   20, 0, 60, 12, 4, 44, 32, 8, 56, 28, 16, 52, 36, 24, 48, 40
        .balign 64
dram_data:
        .zero   512
