/* ==========================================================================
 * vec_sub_mem.S : vector loads and stores at every SEW, LMUL and policy
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Every combination of SEW and LMUL runs with vl three below VLMAX under
   one of the four tail and mask policies, chosen so that each SEW and each
   LMUL meets all four. The loads read a random source area in DRAM into
   v8, which keeps its old elements where an element is inactive, in the
   tail or below vstart, and each loaded group goes to its own result slot.
   The stores write v16 into a target area of their own, which the final
   memory comparison checks. Indexed accesses take EEW 8 offsets from v24,
   i times 7 times the element size modulo 256. They repeat at LMUL 8,
   where the ordered store decides the last value and the unordered one is
   left out. */

        .macro  SETUP sew, lmul, tail, mask
        li      t0, (512 / \sew) * \lmul - 3
        vsetvli s4, t0, e\sew, m\lmul, \tail, \mask
        .endm

        .macro  COMBO sew, lmul, tail, mask
        /* offsets */
        vsetvli t0, zero, e8, m8, tu, mu
        vid.v   v24
        li      t1, (7 * \sew / 8) & 0xff
        vmul.vx v24, v24, t1
        SETUP   \sew, \lmul, \tail, \mask

        /* loads */
        li      t1, 2
        csrw    vstart, t1
        vle\sew\().v v8, (s1), v0.t
        KEEP    v8, \lmul
        li      t2, -3 * \sew / 8
        vlse\sew\().v v8, (s2), t2, v0.t
        KEEP    v8, \lmul
        li      t1, 1
        csrw    vstart, t1
        vluxei8.v v8, (s1), v24, v0.t
        KEEP    v8, \lmul
        vloxei8.v v8, (s1), v24
        KEEP    v8, \lmul
        vle\sew\()ff.v v8, (s1)
        csrr    t3, vl
        KEEP    v8, \lmul
        NK_EXPECT t3, (512 / \sew) * \lmul - 3, 1
        vl\lmul\()re\sew\().v v8, (s1)
        KEEP    v8, \lmul

        /* stores */
        li      t1, 3
        csrw    vstart, t1
        vse\sew\().v v16, (s0), v0.t
        addi    s0, s0, 64 * \lmul
        li      t2, 2 * \sew / 8
        vsse\sew\().v v16, (s0), t2, v0.t
        addi    s0, s0, 128 * \lmul
        vsoxei8.v v16, (s0), v24, v0.t
        addi    s0, s0, 256
        /* unordered only where no offset repeats */
        .if     \lmul <= 4
        li      t1, 4
        csrw    vstart, t1
        vsuxei8.v v16, (s0), v24
        addi    s0, s0, 256
        .endif
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        RANDOM_VREGS

        /* ------------------------------------------------------------ random source */
        la      s1, source
        mv      t0, s1
        vs8r.v  v0, (t0)
        addi    t0, t0, 512
        vs8r.v  v8, (t0)
        addi    t0, t0, 512
        vs8r.v  v16, (t0)
        addi    t0, t0, 512
        vs8r.v  v24, (t0)
        li      t0, 2048 - 64
        add     s2, s1, t0
        RANDOM_MASK
        KEEP_INIT
        la      s0, target

        /* ------------------------------------------------------------ SEW and LMUL, policies in a Latin square */
        COMBO   8, 1, tu, mu
        COMBO   8, 2, ta, mu
        COMBO   8, 4, tu, ma
        COMBO   8, 8, ta, ma
        COMBO   16, 1, ta, mu
        COMBO   16, 2, tu, ma
        COMBO   16, 4, ta, ma
        COMBO   16, 8, tu, mu
        COMBO   32, 1, tu, ma
        COMBO   32, 2, ta, ma
        COMBO   32, 4, tu, mu
        COMBO   32, 8, ta, mu
        COMBO   64, 1, ta, ma
        COMBO   64, 2, tu, mu
        COMBO   64, 4, ta, mu
        COMBO   64, 8, tu, ma

        KEEP_CHECK
        la      t0, target_end
        bleu    s0, t0, 1f
        NK_FAIL 2
1:      li      a0, 0
        ret

        .data
/* within one page, so that QEMU's fault-only-first load finds every
   element's page mapped and does not shorten vl, which RVV 1.0 allows */
        .balign 4096
source:
        .zero   2048
target:
        .fill   4 * (192 * 15) + 16 * 512, 1, 0x5a
target_end:

/* six loaded groups of LMUL registers for each of the 16 combinations */
        KEEP_AREA 4 * 6 * 15 * 64
