/* ==========================================================================
 * vec_scalar_range.S : scalar loads at the ends of a pending vector store
 * ========================================================================== */
#include "nk_test.h"

#define LOCAL     (NK_SMEM_BASE + 0x5000)
#define REMOTE    (NK_SMEM_BASE + 9 * NK_SMEM_TILE_SIZE + 0x5000)

/* The unit-stride store writes bytes 67 to 180 of a 256-byte area, so its
   range starts at byte 3 of a word and ends at byte 4 of one. The strided
   store at e32 with a stride of -12 writes ten words from byte 152 down to
   byte 44, a range from byte 44 to byte 155. */
#define UNIT_FIRST    67
#define UNIT_BYTES    114
#define STRIDE_TOP    152
#define STRIDE_COUNT  10

/* A byte store with a stride of -7 from byte 156 writes eight bytes down to
   byte 107, so that its range ends inside words, halves and half words at
   both ends. */
#define BYTE_TOP      156
#define BYTE_COUNT    8

/* A fresh store, then one scalar load; the loaded value is summed into s4
   and passes the retire comparison itself. */
        .macro  UNIT_THEN load, offset
        vadd.vi v4, v4, 1
        vse8.v  v4, (s1)
        \load   t0, \offset(s0)
        add     s4, s4, t0
        .endm

        .macro  STRIDED_THEN load, offset
        vadd.vi v6, v6, 1
        vsse32.v v6, (s2), s3
        \load   t0, \offset(s0)
        add     s4, s4, t0
        .endm

        .macro  BYTES_THEN load, offset
        vadd.vi v10, v10, 1
        vsse8.v v10, (s5), s6
        \load   t0, \offset(s0)
        add     s4, s4, t0
        .endm

/* Every load size at the low end, inside and at the high end of the
   unit-stride range (bytes 67 to 180). */
        .macro  UNIT_LOADS
        UNIT_THEN ld, 56
        UNIT_THEN ld, 64
        UNIT_THEN ld, 72
        UNIT_THEN ld, 176
        UNIT_THEN ld, 184
        UNIT_THEN lw, 60
        UNIT_THEN lw, 64
        UNIT_THEN lwu, 68
        UNIT_THEN lw, 176
        UNIT_THEN lwu, 180
        UNIT_THEN lw, 184
        UNIT_THEN lh, 64
        UNIT_THEN lh, 66
        UNIT_THEN lhu, 68
        UNIT_THEN lh, 178
        UNIT_THEN lhu, 180
        UNIT_THEN lh, 182
        UNIT_THEN lb, 66
        UNIT_THEN lbu, 67
        UNIT_THEN lb, 120
        UNIT_THEN lb, 180
        UNIT_THEN lbu, 181
        .endm

/* The same around the strided range (bytes 44 to 155), where the first
   element is the highest. */
        .macro  STRIDED_LOADS
        STRIDED_THEN ld, 32
        STRIDED_THEN ld, 40
        STRIDED_THEN ld, 48
        STRIDED_THEN ld, 152
        STRIDED_THEN ld, 160
        STRIDED_THEN lw, 40
        STRIDED_THEN lwu, 44
        STRIDED_THEN lw, 96
        STRIDED_THEN lw, 152
        STRIDED_THEN lwu, 156
        STRIDED_THEN lh, 42
        STRIDED_THEN lhu, 44
        STRIDED_THEN lh, 154
        STRIDED_THEN lhu, 156
        STRIDED_THEN lb, 43
        STRIDED_THEN lbu, 44
        STRIDED_THEN lb, 155
        STRIDED_THEN lbu, 156
        .endm

/* The same around the byte range (bytes 107 to 156). */
        .macro  BYTE_LOADS
        BYTES_THEN ld, 96
        BYTES_THEN ld, 104
        BYTES_THEN ld, 152
        BYTES_THEN ld, 160
        BYTES_THEN lw, 100
        BYTES_THEN lwu, 104
        BYTES_THEN lw, 128
        BYTES_THEN lw, 156
        BYTES_THEN lwu, 160
        BYTES_THEN lh, 104
        BYTES_THEN lhu, 106
        BYTES_THEN lh, 156
        BYTES_THEN lhu, 158
        BYTES_THEN lb, 106
        BYTES_THEN lbu, 107
        BYTES_THEN lb, 156
        BYTES_THEN lbu, 157
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s4, 0
        li      s3, -12
        li      t0, UNIT_BYTES
        vsetvli zero, t0, e8, m2, tu, mu
        vid.v   v4
        vadd.vi v4, v4, 3
        vsetivli zero, STRIDE_COUNT, e32, m1, tu, mu
        vid.v   v6
        vsll.vi v6, v6, 20
        vsetivli zero, BYTE_COUNT, e8, m1, tu, mu
        vid.v   v10
        vadd.vi v10, v10, 9
        li      s6, -7

        .irp    area, LOCAL, REMOTE, dram_area
        /* ------------------------------------------------------------ known contents */
        .ifc    \area, dram_area
        la      s0, dram_area
        .else
        li      s0, \area
        .endif
        vsetvli t0, zero, e8, m4, tu, mu
        vmv.v.i v8, -1
        vse8.v  v8, (s0)
        addi    s1, s0, UNIT_FIRST
        addi    s2, s0, STRIDE_TOP
        addi    s5, s0, BYTE_TOP

        /* ------------------------------------------------------------ unit-stride store */
        li      t0, UNIT_BYTES
        vsetvli zero, t0, e8, m2, tu, mu
        UNIT_LOADS

        /* ------------------------------------------------------------ strided store, negative stride */
        vsetivli zero, STRIDE_COUNT, e32, m1, tu, mu
        STRIDED_LOADS

        /* ------------------------------------------------------------ byte store, negative stride */
        vsetivli zero, BYTE_COUNT, e8, m1, tu, mu
        BYTE_LOADS
        .endr

        /* ------------------------------------------------------------ final words pass the retire comparison */
        li      a0, LOCAL
        li      a1, REMOTE
        la      a2, dram_area
        .irp    base, a0, a1, a2
        ld      t1, 40(\base)
        ld      t2, 80(\base)
        ld      t3, 152(\base)
        ld      t4, 176(\base)
        add     s4, s4, t1
        add     s4, s4, t2
        add     s4, s4, t3
        add     s4, s4, t4
        .endr
        li      a0, 0
        ret

        .data
        .balign 64
dram_area:
        .zero   256
