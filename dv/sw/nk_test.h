/* ==========================================================================
 * nk_test.h : test program support for C and assembly
 * ========================================================================== */
#ifndef NK_TEST_H
#define NK_TEST_H

/* ---------------------------------------------------------------- CSR fields */
#define MSTATUS_MIE          0x8
#define MSTATUS_MPIE         0x80
#define MSTATUS_VS_INITIAL   0x200
#define MSTATUS_VS           0x600
#define MSTATUS_MPP          0x1800
#define MSTATUS_MPRV         0x20000
#define MSTATUS_TW           0x200000

#define MIP_MSIP             0x8
#define MIP_MTIP             0x80
#define MIP_MEIP             0x800
#define MIP_BARRIER          0x10000

#define CAUSE_INTERRUPT      0x8000000000000000

#define PMP_R                0x01
#define PMP_W                0x02
#define PMP_X                0x04
#define PMP_TOR              0x08
#define PMP_NA4              0x10
#define PMP_NAPOT            0x18
#define PMP_L                0x80

#ifdef __ASSEMBLER__

/* nk_regs.h is C only, so assembly programs take the few addresses they
   need from here. */
#define NK_CTRL_BASE         0x02000000
#define NK_SMEM_BASE         0x10000000
#define NK_SMEM_TILE_SIZE    0x20000
#define NK_DRAM_BASE         0x80000000
#define NK_HR_MSIP_OFFSET    0x0000
#define NK_HR_MTIMECMP_OFFSET 0x4000
#define NK_HR_MTIME_OFFSET   0xbff8
#define NK_HR_ARRIVE_OFFSET  0xc000
#define NK_CR_FETCH_EN       0x0010
#define NK_CR_PRESCALE       0x0014
#define NK_CR_BARRIER_MASK_0 0x0080
#define NK_CR_TILE_PART      0x1000
#define NK_CR_COMMIT         0x1008
#define NK_CR_PART_0         0x1100

/* One configuration write, applied through the AXI4-Lite port before the
   harts are released. */
        .macro NK_CONFIG offset, value
        .pushsection .nk_config, "", @progbits
        .word   \offset, \value
        .popsection
        .endm

/* One configuration write while the harts run, after the given number of
   cycles since the previous one. */
        .macro NK_CONFIG_RUN delay, offset, value
        .pushsection .nk_config_run, "", @progbits
        .word   0xffff, \delay, \offset, \value
        .popsection
        .endm

/* A configuration register value that the testbench reads back at the end
   of a cluster run. */
        .macro NK_EXPECT_CFG offset, value
        .pushsection .nk_expect_cfg, "", @progbits
        .word   \offset, \value
        .popsection
        .endm

/* Clears every vector register, which reset leaves undefined. */
        .macro NK_VECTOR_INIT
        vsetvli t0, x0, e8, m8, tu, mu
        vmv.v.i v0, 0
        vmv.v.i v8, 0
        vmv.v.i v16, 0
        vmv.v.i v24, 0
        vsetvli t0, x0, e64, m1, tu, mu
        li      t0, 0
        .endm

/* Ends the program: PASS with code 0, FAIL with a code. */
        .macro NK_PASS
        li      a0, 0
        j       nk_exit
        .endm

        .macro NK_FAIL code
        li      a0, \code
        j       nk_exit
        .endm

/* Branches to a failure with the given code unless the registers match. */
        .macro NK_EXPECT reg, expected, code
        li      t6, \expected
        beq     \reg, t6, 98765f
        NK_FAIL \code
98765:
        .endm

#else

#include <stdint.h>
#include "nk_regs.h"

/* ---------------------------------------------------------------- configuration */
#define NK_STR2(x) #x
#define NK_STR(x)  NK_STR2(x)
#define NK_CONFIG(offset, value)                                                  \
  __asm__(".pushsection .nk_config, \"\", @progbits\n"                          \
          ".word " NK_STR(offset) ", " NK_STR(value) "\n"                       \
          ".popsection")

/* ---------------------------------------------------------------- CSR access */
#define read_csr(reg) ({ uint64_t v_; __asm__ volatile("csrr %0, " #reg : "=r"(v_)); v_; })
#define write_csr(reg, val) __asm__ volatile("csrw " #reg ", %0" ::"r"((uint64_t)(val)))
#define set_csr(reg, val) __asm__ volatile("csrs " #reg ", %0" ::"r"((uint64_t)(val)))
#define clear_csr(reg, val) __asm__ volatile("csrc " #reg ", %0" ::"r"((uint64_t)(val)))

/* ---------------------------------------------------------------- memory */
#define NK_REG32(addr) (*(volatile uint32_t *)(uintptr_t)(addr))
#define NK_REG64(addr) (*(volatile uint64_t *)(uintptr_t)(addr))

static inline void nk_fence(void) { __asm__ volatile("fence" ::: "memory"); }
static inline void nk_wfi(void) { __asm__ volatile("wfi" ::: "memory"); }
static inline uint64_t nk_hartid(void) { return read_csr(mhartid); }

static inline void *nk_tile_mem(unsigned tile, uint64_t offset)
{
  return (void *)(uintptr_t)(NK_SMEM_TILE(tile) + offset);
}

/* ---------------------------------------------------------------- barriers */
/* Arrive at group g and sleep until its event; the event bit is cleared
   before returning. */
static inline void nk_barrier(unsigned group)
{
  set_csr(mie, NK_MIP_BARRIER);
  nk_fence();
  NK_REG32(NK_HR_ARRIVE(group)) = 1;
  while (!(read_csr(mip) & NK_MIP_BARRIER))
    nk_wfi();
  clear_csr(mip, NK_MIP_BARRIER);
}

/* ---------------------------------------------------------------- results */
void nk_exit(int code) __attribute__((noreturn));
uint64_t nk_handle_trap(uint64_t *frame, uint64_t cause, uint64_t epc, uint64_t tval);

#define NK_CHECK(cond, code)                                                      \
  do {                                                                            \
    if (!(cond))                                                                  \
      return (code);                                                              \
  } while (0)

#endif
#endif
