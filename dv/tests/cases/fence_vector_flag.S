/* ==========================================================================
 * fence_vector_flag.S : vector data and a flag behind FENCE, two harts
 * ========================================================================== */
#include "nk_test.h"

        NK_CONFIG NK_CR_FETCH_EN, 0x21

#define READER    5
#define ROUNDS    6
#define FLAG_W    (NK_SMEM_BASE + 0x6000)
#define ACK       (NK_SMEM_BASE + 0x6040)
#define FLAG_R    (NK_SMEM_BASE + READER * NK_SMEM_TILE_SIZE + 0x6000)
#define DATA_W    (NK_SMEM_BASE + 0x7000)
#define DATA_FAR  (NK_SMEM_BASE + 10 * NK_SMEM_TILE_SIZE + 0x7000)

/* Hart 0 writes 256 bytes of round data with vse32.v, orders them with
   FENCE and raises a flag, then waits for hart 5's acknowledgment. Hart 5
   waits for the flag, reads the data with vle32.v and fails if any element
   is not the round's. Round data is id << 24 | round << 16 | element. */
        .macro  VARIANT id, data, flag, vector
        li      s5, \id
        .ifc    \data, dram_data
        la      s6, dram_data
        .else
        li      s6, \data
        .endif
        li      s7, \flag
        li      s8, \vector
        jal     ra, 1f
        j       2f
1:      beqz    s10, writer
        j       reader
2:
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, ra
        li      s9, ACK
        seqz    s10, a0
        xori    s10, s10, 1
        bnez    s10, 1f
        li      t0, FLAG_W
        sd      zero, 0(t0)
        sd      zero, 0(s9)
        li      t0, FLAG_R
        sd      zero, 0(t0)
1:
        /* ------------------------------------------------------------ data and flag placements */
        VARIANT 1, DATA_FAR, FLAG_W, 0
        VARIANT 2, DATA_FAR, FLAG_W, 1
        VARIANT 3, dram_data, FLAG_W, 0
        VARIANT 4, dram_data, FLAG_R, 1
        VARIANT 5, DATA_W, FLAG_R, 0
        VARIANT 6, DATA_W, FLAG_R, 1
        VARIANT 7, dram_data, FLAG_R, 0

        mv      ra, s11
        li      a0, 0
        ret

/* ==========================================================================
 * Writer, hart 0
 * ========================================================================== */
writer:
        li      s3, 1
1:      slli    t2, s5, 24
        slli    t1, s3, 16
        or      t2, t2, t1
        vsetvli t3, zero, e32, m4, tu, mu
        vid.v   v8
        vadd.vx v8, v8, t2
        vse32.v v8, (s6)

        /* odd variants order only the stores */
        andi    t0, s5, 1
        beqz    t0, 2f
        fence   w, w
        j       3f
2:      fence   rw, rw
3:      slli    t4, s5, 8
        or      t4, t4, s3
        beqz    s8, 4f
        vsetivli zero, 1, e64, m1, tu, mu
        vmv.s.x v16, t4
        vse64.v v16, (s7)
        j       5f
4:      sd      t4, 0(s7)

        /* ------------------------------------------------------------ acknowledgment */
5:      ld      t5, 0(s9)
        bne     t5, t4, 5b
        addi    s3, s3, 1
        li      t6, ROUNDS
        bleu    s3, t6, 1b
        ret

/* ==========================================================================
 * Reader, hart 5
 * ========================================================================== */
reader:
        li      s3, 1
1:      slli    t4, s5, 8
        or      t4, t4, s3
2:      ld      t5, 0(s7)
        bne     t5, t4, 2b
        fence   r, r
        vsetvli t3, zero, e32, m4, tu, mu
        vle32.v v8, (s6)

        /* ------------------------------------------------------------ every element of the round */
        slli    t2, s5, 24
        slli    t1, s3, 16
        or      t2, t2, t1
        vid.v   v12
        vadd.vx v12, v12, t2
        vmsne.vv v1, v8, v12
        vcpop.m t0, v1
        bnez    t0, stale
        fence   rw, rw
        sd      t4, 0(s9)
        addi    s3, s3, 1
        li      t6, ROUNDS
        bleu    s3, t6, 1b
        ret
stale:
        addi    a0, s5, 16
        j       nk_exit

        .data
        .balign 64
dram_data:
        .zero   256
