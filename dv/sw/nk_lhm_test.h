/* ==========================================================================
 * nk_lhm_test.h : monitor test program support for assembly
 * ========================================================================== */
#ifndef NK_LHM_TEST_H
#define NK_LHM_TEST_H

#include "nk_test.h"

/* ---------------------------------------------------------------- registers */
#define NK_CR_IRQ_STATUS        0x0020
#define NK_CR_IRQ_ENABLE        0x0024
#define NK_CR_SAFE_ENABLE       0x0028
#define NK_CR_LHM_CTRL          0x8000
#define NK_CR_LHM_STATUS        0x8004
#define NK_CR_LHM_PAT_COUNT     0x8008
#define NK_CR_LHM_TICK          0x800c
#define NK_CR_LHM_INTERVAL      0x8010
#define NK_CR_LHM_DEPTH         0x8014
#define NK_CR_LHM_CLEAN         0x8018
#define NK_CR_LHM_IDLE          0x801c
#define NK_CR_LHM_TIMEOUT       0x8020
#define NK_CR_LHM_STEPS         0x8024
#define NK_CR_LHM_TILE_EN       0x8028
#define NK_CR_LHM_SKIPS         0x8030
#define NK_CR_LHM_UNTESTED      0x8034
#define NK_CR_LHM_REPO_STATUS   0x8038
#define NK_CR_LHM_LANE_CFG(t)   (0x8040 + 4 * (t))
#define NK_CR_LHM_HIST_CTRL     0x8080
#define NK_CR_LHM_HIST_STATUS   0x8084
#define NK_CR_LHM_HIST_BASE_LO  0x8088
#define NK_CR_LHM_HIST_BASE_HI  0x808c
#define NK_CR_LHM_HIST_SIZE     0x8090
#define NK_CR_LHM_HIST_WRPTR    0x8094
#define NK_CR_LHM_HIST_DROP     0x809c
#define NK_CR_LHM_UT_LANES(r)   (0x80a0 + 4 * (r))
#define NK_CR_LHM_LANE_INFO(t, s) (0xa000 + 0x20 * (t) + 4 * (s))

#define NK_HR_SAFE_CAUSE_OFFSET 0xd000
#define NK_HR_SAFE_CLEAR_OFFSET 0xd004
#define NK_HR_HIST_RDPTR_OFFSET 0xd008
#define NK_HR_HIST_WRPTR_OFFSET 0xd00c

#define NK_IRQ_FENCED           0x02
#define NK_IRQ_EXHAUSTED        0x04
#define NK_IRQ_HIST             0x08
#define NK_IRQ_SPARE_BAD        0x10
#define NK_IRQ_UNTESTED         0x20

#define NK_LHM_MAP_IDENTITY     0x688
#define NK_LHM_FENCED(s)        (1 << (16 + (s)))
#define NK_LHM_UNUSABLE(s)      (1 << (21 + (s)))
#define NK_LHM_WORN(s)          (1 << (26 + (s)))

/* ---------------------------------------------------------------- history entry */
/* Word 1 of an entry (Section 13.10 of the specification) */
#define HE_TILE_SHIFT           0
#define HE_SLOT_SHIFT           4
#define HE_FAIL_SHIFT           7
#define HE_PATTERN_SHIFT        8
#define HE_STEP_SHIFT           16
#define HE_RETEST_SHIFT         20
#define HE_UNTESTED_SHIFT       21
#define HE_TEMP_SHIFT           24
#define HE_DROPPED_SHIFT        32

/* Code of every temperature sample of the sensor model unless +temp_code
   is given */
#define TEMP_CODE               70

/* Cycles the ring reader waits for an entry before it fails */
#define RING_WAIT               40000

/* A register value that the testbench checks at the end of a cluster run:
   the bits of mask must lie between low and high. */
        .macro NK_LHM_EXPECT offset, mask, low, high
        .pushsection .nk_lhm_expect, "", @progbits
        .word   \offset, \mask, \low, \high
        .popsection
        .endm

/* Extracts a field of history word 1 in \reg into \dest. */
        .macro HE_FIELD dest, reg, shift, bits
        srli    \dest, \reg, \shift
        andi    \dest, \dest, (1 << \bits) - 1
        .endm

/* ==========================================================================
 * Safety partition software: interrupt handler and history ring reader
 * ========================================================================== */
/* The reader's state lies in the 64 bytes below the ring, in the safety
   hart's own tile memory: read pointer, base, size, entries read and the
   last HIST_WRPTR seen. */
#define RING_STATE(base)        ((base) - 64)

/* Starts the ring reader at entry 0 of the ring at \base with \size
   entries, and takes the external interrupt. */
        .macro  LHM_SAFETY_START base, size
        li      t0, RING_STATE(\base)
        sd      zero, 0(t0)
        li      t1, \base
        sd      t1, 8(t0)
        li      t1, \size
        sd      t1, 16(t0)
        sd      zero, 24(t0)
        sd      zero, 32(t0)
        la      t0, lhm_causes
        sd      zero, 0(t0)
        li      t0, MIP_MEIP
        csrs    mie, t0
        csrsi   mstatus, MSTATUS_MIE
        .endm

        .macro  LHM_SAFETY_SUPPORT base
/* An external interrupt logs the monitor's sources of SAFE_CAUSE and the
   word at lhm_progress (when set), then clears those sources. Any other
   trap ends the program with code 0x100 + mcause. */
        .globl  nk_handle_trap
nk_handle_trap:
        li      t0, CAUSE_INTERRUPT | 11
        bne     a1, t0, 2f
        li      t1, NK_CTRL_BASE
        li      t2, NK_HR_SAFE_CAUSE_OFFSET
        add     t1, t1, t2
        lw      t3, 0(t1)
        andi    t3, t3, 0x3e
        la      t4, lhm_causes
        ld      t5, 0(t4)
        li      t6, 15
        bgeu    t5, t6, 1f
        addi    t5, t5, 1
        sd      t5, 0(t4)
        slli    t6, t5, 3
        add     t6, t6, t4
        sd      t3, 0(t6)
        la      t0, lhm_progress
        ld      t0, 0(t0)
        beqz    t0, 1f
        ld      t0, 0(t0)
        sd      t0, 128(t6)
        /* the clear must reach nk_part before mret, or the level would
           take the interrupt again */
1:      sw      t3, 4(t1)
        fence
        lw      t0, 0(t1)
        mv      t0, t0
        mv      a0, a2
        ret
2:      andi    a0, a1, 0xff
        addi    a0, a0, 0x100
        j       nk_exit

/* Waits for the next entry of the ring and returns its two words in a0 and
   a1; moves HIST_RDPTR past it. HIST_WRPTR is read only when the entries
   seen last time are used up. Clobbers t0 to t2 and a2 to a5. */
ring_next:
        li      a5, RING_STATE(\base)
        ld      a2, 0(a5)
        ld      t0, 32(a5)
        li      a3, NK_CTRL_BASE
        li      t1, NK_HR_SAFE_CAUSE_OFFSET
        add     a3, a3, t1
        bne     t0, a2, 2f
        csrr    a4, mcycle
1:      lw      t0, 12(a3)
        sd      t0, 32(a5)
        bne     t0, a2, 2f
        csrr    t1, mcycle
        sub     t1, t1, a4
        li      t2, RING_WAIT
        bltu    t1, t2, 1b
        li      a0, 90
        j       nk_exit
2:      ld      t1, 8(a5)
        slli    t2, a2, 4
        add     t1, t1, t2
        ld      a0, 0(t1)
        ld      a1, 8(t1)
        addi    a2, a2, 1
        ld      t2, 16(a5)
        bltu    a2, t2, 3f
        li      a2, 0
        /* the use of both words holds the pointer store until the entry
           has been read, so its slot is handed back only then */
3:      or      t0, a0, a1
        sd      a2, 0(a5)
        sw      a2, 8(a3)
        ld      t2, 24(a5)
        addi    t2, t2, 1
        sd      t2, 24(a5)
        ret

        .data
        .balign 64
/* count, then up to 15 causes; the progress words follow at 128 */
        .globl  lhm_causes
lhm_causes:
        .zero   256
        .globl  lhm_progress
lhm_progress:
        .dword  0
        .text
        .endm

#endif
