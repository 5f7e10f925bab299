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

/* ------------------------------------------------------------ interrupt sources */
#define NK_IRQ_ERR          (1u << 0)
#define NK_IRQ_FENCED       (1u << 1)
#define NK_IRQ_EXHAUSTED    (1u << 2)
#define NK_IRQ_HIST         (1u << 3)
#define NK_IRQ_SPARE_BAD    (1u << 4)

/* ------------------------------------------------------------ error log */
#define NK_ERR_WINDOW       1u
#define NK_ERR_BUS          2u
#define NK_ERR_HART_REG     3u

/* ------------------------------------------------------------ core interrupts */
#define NK_MIP_BARRIER      (1ull << 16)

#endif
