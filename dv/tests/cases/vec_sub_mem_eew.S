/* ==========================================================================
 * vec_sub_mem_eew.S : vector accesses at an EEW other than SEW
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every EEW runs against SEW 8 to 64 at LMUL 1, wherever EMUL is at
   most 8, with vl 3: unit-stride, strided and indexed loads of EEW (the
   indexed data at SEW), and stores of the same kinds into their own
   blocks of the store area, with indices i * 8 in v24 at the index
   width. Masks, policies and vstart change from one pair to the next.
   With EEW_M2 (vec_sub_mem_eew_m2.S) the same runs at LMUL 2. Loaded groups are kept up to their second register,
   and every register is kept at the end. */

/* data group of EEW eew, kept up to its second register */
        .macro  KEEP_DATA eew, sew, lmul
        .if     (\eew * \lmul) <= \sew
        KEEP    v8
        .else
        KEEP    v8, 2
        .endif
        .endm

        .macro  EEW eew, sew, lmul, tail, mask, m
        .if     (\eew * \lmul) <= (8 * \sew)
        li      t0, 8
        vsetvli t0, t0, e\eew, m1, tu, mu
        vid.v   v24
        vsll.vi v24, v24, 3
        li      t0, 3
        vsetvli t0, t0, e\sew, m\lmul, \tail, \mask
        OPM     \m, vle\eew\().v v8, (s5)
        KEEP_DATA \eew, \sew, \lmul
        START   2
        OPM     1-\m, vlse\eew\().v v8, (s5), s3
        KEEP_DATA \eew, \sew, \lmul
        OPM     \m, vluxei\eew\().v v16, (s5), v24
        KEEP    v16
        OPM     1-\m, vse\eew\().v v8, (s2)
        START   1
        addi    t2, s2, 248
        OPM     \m, vsse\eew\().v v8, (t2), s4
        addi    t2, s2, 256
        OPM     1-\m, vsoxei\eew\().v v16, (t2), v24
        addi    s2, s2, 384
        .endif
        .endm

        .macro  PAIR sew, lmul, tail, mask, m
        EEW     8, \sew, \lmul, \tail, \mask, \m
        EEW     16, \sew, \lmul, \tail, \mask, 1-\m
        EEW     32, \sew, \lmul, \tail, \mask, \m
        EEW     64, \sew, \lmul, \tail, \mask, 1-\m
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        RANDOM_VREGS
        la      s5, source
        vs8r.v  v16, (s5)
        RANDOM_MASK
        KEEP_INIT
        la      s2, store_area
        li      s3, 40
        li      s4, -24

        /* ------------------------------------------------------------ SEW and LMUL */
#ifdef EEW_M2
        PAIR    8, 2, ta, ma, 1
        PAIR    16, 2, tu, ma, 0
        PAIR    32, 2, ta, mu, 0
        PAIR    64, 2, tu, mu, 1
#else
        PAIR    8, 1, tu, mu, 0
        PAIR    16, 1, ta, mu, 1
        PAIR    32, 1, tu, ma, 1
        PAIR    64, 1, ta, ma, 0
#endif

        KEEP_ALL
        KEEP_CHECK
        li      a0, 0
        ret

        .data
        .balign 4096
source:
        .zero   512
#ifdef EEW_M2
store_area:
        .fill   15 * 384, 1, 0x5a

        KEEP_AREA 95 * 64
#else
store_area:
        .fill   16 * 384, 1, 0x5a

        KEEP_AREA 92 * 64
#endif
