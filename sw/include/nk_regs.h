/* ==========================================================================
 * nk_regs.h : Nootka-MC address map and register offsets
 * ========================================================================== */

#ifndef NK_REGS_H
#define NK_REGS_H

#include <stdint.h>

/* ------------------------------------------------------------ address map */
#define NK_CTRL_BASE        0x0002000000ull
#define NK_SMEM_BASE        0x0010000000ull
#define NK_SMEM_TILE_SIZE   0x20000ull
#define NK_DRAM_BASE        0x0080000000ull
#define NK_TILES            16
#define NK_PARTS            4
#define NK_WINDOWS          8
#define NK_BARRIERS         8

#define NK_SMEM_TILE(t)     (NK_SMEM_BASE + (uint64_t)(t) * NK_SMEM_TILE_SIZE)

/* ------------------------------------------------------------ hart-visible registers */
#define NK_HR_MSIP(h)       (NK_CTRL_BASE + 0x0000 + 4u * (h))
#define NK_HR_MTIMECMP(h)   (NK_CTRL_BASE + 0x4000 + 8u * (h))
#define NK_HR_MTIME         (NK_CTRL_BASE + 0xbff8)
#define NK_HR_ARRIVE(g)     (NK_CTRL_BASE + 0xc000 + 4u * (g))
#define NK_HR_SAFE_CAUSE    (NK_CTRL_BASE + 0xd000)
#define NK_HR_SAFE_CLEAR    (NK_CTRL_BASE + 0xd004)
#define NK_HR_HIST_RDPTR    (NK_CTRL_BASE + 0xd008)
#define NK_HR_HIST_WRPTR    (NK_CTRL_BASE + 0xd00c)

/* ------------------------------------------------------------ configuration registers */
#define NK_CR_ID            0x0000u
#define NK_CR_STATUS        0x0004u
#define NK_CR_FETCH_EN      0x0010u
#define NK_CR_PRESCALE      0x0014u
#define NK_CR_MTIME_LO      0x0018u
#define NK_CR_MTIME_HI      0x001cu
#define NK_CR_IRQ_STATUS    0x0020u
#define NK_CR_IRQ_ENABLE    0x0024u
#define NK_CR_SAFE_ENABLE   0x0028u
#define NK_CR_ERR_STATUS    0x0040u
#define NK_CR_ERR_INFO      0x0044u
#define NK_CR_ERR_ADDR_LO   0x0048u
#define NK_CR_ERR_ADDR_HI   0x004cu
#define NK_CR_ERR_POP       0x0050u
#define NK_CR_BARRIER_MASK(g) (0x0080u + 4u * (g))
#define NK_CR_BOOT_ADDR_LO(h) (0x0100u + 8u * (h))
#define NK_CR_BOOT_ADDR_HI(h) (0x0104u + 8u * (h))
#define NK_CR_TILE_PART     0x1000u
#define NK_CR_SAFETY_PART   0x1004u
#define NK_CR_COMMIT        0x1008u
#define NK_CR_COMMIT_STAT   0x100cu
#define NK_CR_ACTIVE_OFFSET 0x1000u
#define NK_CR_LHM_BASE      0x8000u

#define NK_ID_VALUE         0x4e4b0100u

/* Shadow table of partition p */
#define NK_CR_PART(p)           (0x1100u + 0x100u * (p))
#define NK_CR_WIN_BASE(p, w)    (NK_CR_PART(p) + 0x00u + 0x10u * (w))
#define NK_CR_WIN_LIMIT(p, w)   (NK_CR_PART(p) + 0x04u + 0x10u * (w))
#define NK_CR_WIN_PERM(p, w)    (NK_CR_PART(p) + 0x08u + 0x10u * (w))
#define NK_CR_WEIGHT(p)         (NK_CR_PART(p) + 0x80u)
#define NK_CR_MESH_RATE(p)      (NK_CR_PART(p) + 0x84u)
#define NK_CR_MESH_BURST(p)     (NK_CR_PART(p) + 0x88u)
#define NK_CR_PORT_RATE(p)      (NK_CR_PART(p) + 0x8cu)
#define NK_CR_PORT_BURST(p)     (NK_CR_PART(p) + 0x90u)
#define NK_CR_AXI_QUOTA(p)      (NK_CR_PART(p) + 0x94u)
#define NK_CR_VC_LEVEL(p)       (NK_CR_PART(p) + 0x98u)

#define NK_PERM_R           0x1u
#define NK_PERM_W           0x2u
#define NK_PERM_X           0x4u
#define NK_RATE_ENABLE      0x80000000u
#define NK_RATE_MIN         0x0001u     /* stored for an enabled rate of 0 */
#define NK_AXI_QUOTA_MIN    1u          /* stored for a quota of 0 */

/* ------------------------------------------------------------ lane health monitor */
#define NK_CR_LHM_CTRL          0x8000u
#define NK_CR_LHM_STATUS        0x8004u
#define NK_CR_LHM_PAT_COUNT     0x8008u
#define NK_CR_LHM_TICK          0x800cu
#define NK_CR_LHM_INTERVAL      0x8010u
#define NK_CR_LHM_DEPTH         0x8014u
#define NK_CR_LHM_CLEAN         0x8018u
#define NK_CR_LHM_IDLE          0x801cu
#define NK_CR_LHM_TIMEOUT       0x8020u
#define NK_CR_LHM_STEPS         0x8024u
#define NK_CR_LHM_TILE_EN       0x8028u
#define NK_CR_LHM_VISITS        0x802cu
#define NK_CR_LHM_SKIPS         0x8030u
#define NK_CR_LHM_UNTESTED      0x8034u
#define NK_CR_LHM_REPO_STATUS   0x8038u
#define NK_CR_LHM_LANE_CFG(t)   (0x8040u + 4u * (t))
#define NK_CR_LHM_HIST_CTRL     0x8080u
#define NK_CR_LHM_HIST_STATUS   0x8084u
#define NK_CR_LHM_HIST_BASE_LO  0x8088u
#define NK_CR_LHM_HIST_BASE_HI  0x808cu
#define NK_CR_LHM_HIST_SIZE     0x8090u
#define NK_CR_LHM_HIST_WRPTR    0x8094u
#define NK_CR_LHM_HIST_RDPTR    0x8098u
#define NK_CR_LHM_HIST_DROP     0x809cu
#define NK_CR_LHM_UT_LANES(r)   (0x80a0u + 4u * (r))
#define NK_CR_LHM_REPO_LO(w)    (0x9000u + 8u * (w))
#define NK_CR_LHM_REPO_HI(w)    (0x9004u + 8u * (w))
#define NK_CR_LHM_LANE_INFO(t, s) (0xa000u + 0x20u * (t) + 4u * (s))

#define NK_LHM_TEST_EN          0x1u
#define NK_LHM_UT_IE            0x2u
#define NK_LHM_STATUS_UT_IRQ    (1u << 3)
#define NK_LHM_STATUS_PENDING   (1u << 4)
#define NK_LHM_REPO_CHECKING    0x1u
#define NK_LHM_REPO_OK          0x2u
#define NK_LHM_REPO_MISMATCH    0x4u
#define NK_LHM_REPO_INDEX(v)    (((v) >> 8) & 0xffu)
#define NK_LHM_REPO_ADDR(v)     (((v) >> 16) & 0x1ffu)
#define NK_LHM_UT_BIT(t, s)     (1u << (8u * ((t) & 3u) + (s)))
#define NK_LHM_DRAIN_EN         0x1u
#define NK_LHM_HIST_ERR         (1u << 16)
#define NK_LHM_REPO_WORDS       512
#define NK_LHM_HIST_ENTRY_BYTES 16

/* LANE_CFG fields */
#define NK_LHM_MAP_IDENTITY     0x688u
#define NK_LHM_MAP_SLOT(l, s)   ((uint32_t)(s) << (3u * (l)))
#define NK_LHM_FENCED(s)        (1u << (16u + (s)))
#define NK_LHM_UNUSABLE(s)      (1u << (21u + (s)))
#define NK_LHM_WORN(s)          (1u << (26u + (s)))

/* Pattern control word */
#define NK_PAT_UNIT_MAC         (1ull << 7)
#define NK_PAT_HAS_A            (1ull << 12)
#define NK_PAT_HAS_B            (1ull << 13)
#define NK_PAT_HAS_C            (1ull << 14)
#define NK_PAT_HAS_D            (1ull << 15)
#define NK_PAT_HAS_E1           (1ull << 16)
#define NK_PAT_SAT              (1ull << 17)
#define NK_PAT_HAS_F            (1ull << 21)
#define NK_PAT_INDEX(i)         ((uint64_t)(i) << 32)
#define NK_PAT_COUNT(n)         ((uint64_t)(n) << 40)
#define NK_PAT_SEED(s)          ((uint64_t)(s) << 48)

/* Pattern position word */
#define NK_PAT_F_EN(e)          ((uint64_t)(e) & 0xffu)
#define NK_PAT_F_VM             (1ull << 8)
#define NK_PAT_F_MIDX(m)        ((uint64_t)(m) << 9)
#define NK_PAT_F_LANE(l)        ((uint64_t)(l) << 16)
#define NK_PAT_F_LO(b)          ((uint64_t)(b) << 18)
#define NK_PAT_F_HI(b)          ((uint64_t)(b) << 25)

/* History entry, word 1 */
#define NK_HE_TILE(w)           ((unsigned)((w) & 0xfu))
#define NK_HE_SLOT(w)           ((unsigned)(((w) >> 4) & 0x7u))
#define NK_HE_FAIL(w)           ((unsigned)(((w) >> 7) & 0x1u))
#define NK_HE_PATTERN(w)        ((unsigned)(((w) >> 8) & 0xffu))
#define NK_HE_STEP(w)           ((unsigned)(((w) >> 16) & 0xfu))
#define NK_HE_RETEST(w)         ((unsigned)(((w) >> 20) & 0x1u))
#define NK_HE_UNTESTED(w)       ((unsigned)(((w) >> 21) & 0x1u))
#define NK_HE_TEMP(w)           ((unsigned)(((w) >> 24) & 0xffu))
#define NK_HE_DROPPED(w)        ((unsigned)(((w) >> 32) & 0xffffu))

/* ------------------------------------------------------------ interrupt sources */
#define NK_IRQ_ERR          (1u << 0)
#define NK_IRQ_FENCED       (1u << 1)
#define NK_IRQ_EXHAUSTED    (1u << 2)
#define NK_IRQ_HIST         (1u << 3)
#define NK_IRQ_SPARE_BAD    (1u << 4)
#define NK_IRQ_UNTESTED     (1u << 5)

/* ------------------------------------------------------------ error log */
#define NK_ERR_WINDOW       1u
#define NK_ERR_BUS          2u
#define NK_ERR_HART_REG     3u

/* ------------------------------------------------------------ core interrupts */
#define NK_MIP_BARRIER      (1ull << 16)

#endif
