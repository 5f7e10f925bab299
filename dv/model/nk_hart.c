/* ==========================================================================
 * nk_hart.c : RV64IMA_Zicsr hart with M and U modes
 * ========================================================================== */
#include <string.h>

#include "nk_model.h"

#define MSTATUS_MIE   (1ull << 3)
#define MSTATUS_MPIE  (1ull << 7)
#define MSTATUS_VS    (3ull << 9)
#define MSTATUS_MPP   (3ull << 11)
#define MSTATUS_MPRV  (1ull << 17)
#define MSTATUS_TW    (1ull << 21)
#define MSTATUS_UXL   (2ull << 32)
#define MSTATUS_SD    (1ull << 63)
#define MSTATUS_WMASK (MSTATUS_MIE | MSTATUS_MPIE | MSTATUS_VS | MSTATUS_MPP | MSTATUS_MPRV | MSTATUS_TW)

#define MIE_WMASK     ((1ull << NK_IRQ_MSI) | (1ull << NK_IRQ_MTI) | (1ull << NK_IRQ_MEI) | \
                       (1ull << NK_IRQ_BARRIER))
#define MIP_WMASK     (1ull << NK_IRQ_BARRIER)
#define MCOUNTEREN_WMASK 0x5ull

#define MISA_VALUE    ((2ull << 62) | (1ull << 0) | (1ull << 8) | (1ull << 12) | (1ull << 20))

/* ------------------------------------------------------------- instruction fields */
#define OPC(i)    ((i) & 0x7f)
#define RD(i)     (((i) >> 7) & 0x1f)
#define FUNCT3(i) (((i) >> 12) & 0x7)
#define RS1(i)    (((i) >> 15) & 0x1f)
#define RS2(i)    (((i) >> 20) & 0x1f)
#define FUNCT7(i) ((i) >> 25)

static int64_t imm_i(uint32_t i) { return (int64_t)(int32_t)i >> 20; }

static int64_t imm_s(uint32_t i)
{
  return ((int64_t)(int32_t)i >> 25 << 5) | ((i >> 7) & 0x1f);
}

static int64_t imm_b(uint32_t i)
{
  return ((int64_t)(int32_t)i >> 31 << 12) | (((i >> 7) & 1) << 11) |
         (((i >> 25) & 0x3f) << 5) | (((i >> 8) & 0xf) << 1);
}

static int64_t imm_u(uint32_t i) { return (int64_t)(int32_t)(i & 0xfffff000u); }

static int64_t imm_j(uint32_t i)
{
  return ((int64_t)(int32_t)i >> 31 << 20) | (i & 0xff000) | (((i >> 20) & 1) << 11) |
         (((i >> 21) & 0x3ff) << 1);
}

static uint64_t sext32(uint64_t v) { return (uint64_t)(int64_t)(int32_t)v; }

/* ------------------------------------------------------------- execution context */
typedef struct {
  int      trap;
  uint64_t cause;
  uint64_t tval;
} exc_t;

static void raise(exc_t *e, uint64_t cause, uint64_t tval)
{
  if (!e->trap) {
    e->trap = 1;
    e->cause = cause;
    e->tval = tval;
  }
}

/* ==========================================================================
 * Reset and traps
 * ========================================================================== */

void nk_hart_reset(nk_model_t *m, int hart, uint64_t boot)
{
  nk_hart_t *h = &m->hart[hart];
  int enabled = h->enabled;

  memset(h, 0, sizeof *h);
  h->enabled = enabled;
  h->pc = boot;
  h->priv = 3;
  h->mstatus = MSTATUS_UXL;
  h->sc_hint = -1;
  nk_vec_reset(h);
}

void nk_hart_trap(nk_model_t *m, nk_hart_t *h, uint64_t cause, uint64_t tval)
{
  uint64_t base = h->mtvec & ~3ull;
  uint64_t st = h->mstatus;

  (void)m;
  h->mepc = h->pc;
  h->mcause = cause;
  h->mtval = tval;
  st = (st & ~MSTATUS_MPIE) | ((st & MSTATUS_MIE) ? MSTATUS_MPIE : 0);
  st &= ~MSTATUS_MIE;
  st = (st & ~MSTATUS_MPP) | ((uint64_t)h->priv << 11);
  h->mstatus = st;
  h->priv = 3;
  h->lr_valid = 0;
  h->wfi = 0;
  if ((h->mtvec & 1) && (cause & NK_CAUSE_INTERRUPT))
    h->pc = base + 4 * (cause & 0x3f);
  else
    h->pc = base;
}

static uint64_t enabled_interrupts(nk_model_t *m, int hart)
{
  nk_hart_t *h = &m->hart[hart];
  uint64_t ready = nk_irq_pending(m, hart) & h->mie;

  if (h->priv == 3 && !(h->mstatus & MSTATUS_MIE))
    return 0;
  return ready;
}

/* Priority: external, software, timer, then the barrier event. */
int nk_hart_take_pending_interrupt(nk_model_t *m, int hart, nk_commit_t *c)
{
  static const int order[] = {NK_IRQ_MEI, NK_IRQ_MSI, NK_IRQ_MTI, NK_IRQ_BARRIER};
  nk_hart_t *h = &m->hart[hart];
  uint64_t ready;

  if (h->wfi && (nk_irq_pending(m, hart) & h->mie))
    h->wfi = 0;
  ready = enabled_interrupts(m, hart);
  if (!ready)
    return 0;
  for (unsigned i = 0; i < sizeof order / sizeof order[0]; i++) {
    if (ready & (1ull << order[i]))
      return nk_hart_interrupt(m, hart, NK_CAUSE_INTERRUPT | (uint64_t)order[i], c);
  }
  return 0;
}

/* Takes an interrupt named by the design; returns 0 when the model has it disabled. */
int nk_hart_interrupt(nk_model_t *m, int hart, uint64_t cause, nk_commit_t *c)
{
  nk_hart_t *h = &m->hart[hart];
  int code = (int)(cause & 0x3f);
  int allowed = (h->mie >> code) & 1;

  if (h->priv == 3 && !(h->mstatus & MSTATUS_MIE))
    allowed = 0;
  memset(c, 0, sizeof *c);
  c->hart = hart;
  c->pc = h->pc;
  c->priv = h->priv;
  c->trap = 1;
  c->cause = cause;
  nk_hart_trap(m, h, cause, 0);
  return allowed;
}

/* ==========================================================================
 * Data access
 * ========================================================================== */

static int data_priv(nk_hart_t *h)
{
  if (h->priv == 3 && (h->mstatus & MSTATUS_MPRV))
    return (int)((h->mstatus & MSTATUS_MPP) >> 11);
  return h->priv;
}

/* Checks one access; returns 0 when it may go ahead, else the trap cause. */
static int check_access(nk_model_t *m, int hart, uint64_t addr, int size, int access, int atomic)
{
  nk_hart_t *h = &m->hart[hart];
  int fault = access == NK_ACC_STORE ? NK_CAUSE_STORE_ACCESS : NK_CAUSE_LOAD_ACCESS;
  int priv = data_priv(h);

  if (addr & (uint64_t)(size - 1))
    return access == NK_ACC_STORE ? NK_CAUSE_STORE_MISALIGNED : NK_CAUSE_LOAD_MISALIGNED;
  if (addr >= NK_PADDR_LIMIT)
    return fault;
  if (atomic && !nk_mem_is_smem(addr))
    return fault;
  if (!nk_mem_is_ctrl(addr) && !nk_mem_is_backed(addr, (uint64_t)size))
    return fault;
  if (!nk_pmp_allows(h, addr, (uint64_t)size, atomic == 2 ? NK_ACC_AMO : access, priv))
    return fault;
  if (!nk_window_allows(m, hart, addr, (uint64_t)size, atomic == 2 ? NK_ACC_AMO : access))
    return fault;
  return 0;
}

uint64_t nk_extend(uint64_t v, int size, int sign)
{
  if (size == 8)
    return v;
  unsigned bits = 8u * (unsigned)size;
  uint64_t mask = (1ull << bits) - 1;
  v &= mask;
  if (sign && (v >> (bits - 1)) & 1)
    v |= ~mask;
  return v;
}

static void note_tohost(nk_model_t *m, uint64_t addr, uint64_t value)
{
  if (m->tohost_valid && addr == m->tohost_addr && value != 0) {
    m->tohost_written = 1;
    m->tohost_value = value;
  }
}

/* Performs a data access now, or queues it for the home in ordered mode.
 * Returns 1 when the read value is known, 2 when the design decides it. */
static int perform_or_queue(nk_model_t *m, int hart, int op, uint64_t addr, int size,
                            uint64_t wdata, int rd, int sign, uint64_t *value)
{
  if (nk_mem_is_ctrl(addr)) {
    uint64_t offset = addr - NK_CTRL_BASE;
    if (op == NK_MOP_WRITE) {
      nk_ctrl_write(m, hart, offset, size, wdata);
      *value = 0;
    } else {
      *value = nk_extend(nk_ctrl_read(m, hart, offset, size), size, sign);
    }
    /* nk_lhm sets SAFE_CAUSE bits and moves HIST_WRPTR on its own timing */
    if (offset == NK_HR_SAFE_CAUSE || offset == NK_HR_HIST_WRPTR)
      return 2;
    return offset >= NK_HR_MTIME && offset < NK_HR_MTIME + 8 ? 2 : 1;
  }

  if (op == NK_MOP_WRITE)
    note_tohost(m, addr, wdata);

  if (nk_bus_error(m, addr)) {
    *value = 0;
    return 1;
  }

  if (!m->opt.ordered || !nk_mem_is_smem(addr)) {
    int sc_fail;
    uint64_t v = nk_home_perform(m, hart, op, addr, size, wdata, &sc_fail);
    *value = op == NK_MOP_SC ? v : nk_extend(v, size, sign);
    return 1;
  }
  return nk_order_access(m, hart, op, addr, size, wdata, rd, sign, value);
}

/* Whether an SC that passed its checks goes to its bank. The core fails it
 * itself when its address differs from the last LR's or a trap or xRET came
 * between them. After another SC without a new LR, or after a commit that
 * held the tile and may have dropped an instruction at WB as an interrupt
 * would, either is allowed. RISC-V has an SC after an SC fail, and its bank
 * fails it too unless the first SC failed in the core. The design's choice
 * is read from its retire trace, or from an early bank access of the SC;
 * with neither, a bank access that comes later is still taken for it. */
static int sc_sent(nk_model_t *m, int hart, uint64_t addr)
{
  nk_hart_t *h = &m->hart[hart];

  h->sc_open = 0;
  if (!h->lr_valid || h->lr_addr != addr)
    return 0;
  if (!h->sc_either)
    return 1;

  switch (m->opt.sc_repeat) {
  case NK_SC_REPEAT_SEND:
    return 1;
  case NK_SC_REPEAT_RANDOM:
    return (int)(nk_model_random(m) & 1);
  case NK_SC_REPEAT_DESIGN:
    if (m->opt.ordered && nk_mem_is_smem(addr) && nk_order_early_sc(m, hart, addr))
      return 1;
    if (h->sc_hint >= 0)
      return h->sc_hint;
    h->sc_open = 1;
    h->sc_open_word = addr & ~7ull;
    return 0;
  default:
    return 0;
  }
}

/* Immediate access used by the vector unit and the DPI peek path. */
int nk_hart_data_access(nk_model_t *m, int hart, uint64_t addr, int size, int access,
                        uint64_t *value)
{
  int cause = check_access(m, hart, addr, size, access, 0);

  if (cause)
    return cause;
  if (nk_mem_is_ctrl(addr)) {
    if (access == NK_ACC_STORE)
      nk_ctrl_write(m, hart, addr - NK_CTRL_BASE, size, *value);
    else
      *value = nk_ctrl_read(m, hart, addr - NK_CTRL_BASE, size);
    return 0;
  }
  if (nk_bus_error(m, addr)) {
    if (access != NK_ACC_STORE)
      *value = 0;
    return 0;
  }
  if (access == NK_ACC_STORE) {
    note_tohost(m, addr, *value);
    /* In ordered mode the store's bank write clears the reservations of
       the word when the bank performs it, which may be before or after
       this retirement. */
    if (m->opt.ordered && nk_mem_is_smem(addr))
      nk_mem_poke(m, addr, size, *value);
    else
      nk_home_perform(m, hart, NK_MOP_WRITE, addr, size, *value, NULL);
  } else {
    *value = nk_home_perform(m, hart, NK_MOP_READ, addr, size, 0, NULL);
  }
  if (m->opt.ordered && !m->opt.vreq_observed && nk_mem_is_smem(addr) && access == NK_ACC_STORE)
    nk_vec_expect_word(m, hart, addr & ~7ull, 1);
  return 0;
}

/* ==========================================================================
 * CSRs
 * ========================================================================== */

static int pmp_locked(nk_hart_t *h, int i) { return (h->pmpcfg[i] & 0x80) != 0; }

static uint64_t pmpaddr_read(nk_hart_t *h, int i)
{
  uint64_t v = h->pmpaddr[i];
  uint8_t mode = h->pmpcfg[i] & 0x18;

  /* 8-byte granularity: bit 0 reads zero unless the entry is NAPOT */
  if (mode != 0x18)
    v &= ~1ull;
  return v;
}

/* Returns 0 on success, 1 for an illegal access. */
static int csr_access(nk_model_t *m, int hart, int csr, uint64_t *old, int write, uint64_t value)
{
  nk_hart_t *h = &m->hart[hart];
  int priv_needed = (csr >> 8) & 3;

  if (priv_needed > h->priv)
    return 1;
  if (write && ((csr >> 10) & 3) == 3)
    return 1;

  if (csr == 0x008 || csr == 0x009 || csr == 0x00a || csr == 0x00f || csr == 0xc20 ||
      csr == 0xc21 || csr == 0xc22) {
    if (!(h->mstatus & MSTATUS_VS))
      return 1;
    if (nk_vec_csr(h, csr, old, write, value))
      return 1;
    if (write)
      h->mstatus |= MSTATUS_VS;
    return 0;
  }

  switch (csr) {
  case 0x300: {
    uint64_t st = h->mstatus;
    if (((st & MSTATUS_VS) >> 9) == 3)
      st |= MSTATUS_SD;
    *old = st;
    if (write) {
      uint64_t next = (h->mstatus & ~MSTATUS_WMASK) | (value & MSTATUS_WMASK);
      uint64_t mpp = (next & MSTATUS_MPP) >> 11;
      /* MPP is WARL over M and U: S and the reserved value become U */
      if (mpp == 1 || mpp == 2)
        next &= ~MSTATUS_MPP;
      h->mstatus = next;
    }
    return 0;
  }
  case 0x301: *old = MISA_VALUE; return 0;
  case 0x304:
    *old = h->mie;
    if (write)
      h->mie = value & MIE_WMASK;
    return 0;
  case 0x305:
    *old = h->mtvec;
    if (write && (value & 3) < 2)
      h->mtvec = value;
    return 0;
  case 0x306:
    *old = h->mcounteren;
    if (write)
      h->mcounteren = value & MCOUNTEREN_WMASK;
    return 0;
  case 0x340:
    *old = h->mscratch;
    if (write)
      h->mscratch = value;
    return 0;
  case 0x341:
    *old = h->mepc;
    if (write)
      h->mepc = value & ~3ull;
    return 0;
  case 0x342:
    *old = h->mcause;
    if (write)
      h->mcause = value;
    return 0;
  case 0x343:
    *old = h->mtval;
    if (write)
      h->mtval = value;
    return 0;
  case 0x344:
    *old = nk_irq_pending(m, hart);
    if (write)
      h->mip_soft = (h->mip_soft & ~MIP_WMASK) | (value & MIP_WMASK);
    return 0;
  case 0x3a0: {
    uint64_t v = 0;
    for (int i = 0; i < NK_PMP_ENTRIES; i++)
      v |= (uint64_t)h->pmpcfg[i] << (8 * i);
    *old = v;
    if (write) {
      for (int i = 0; i < NK_PMP_ENTRIES; i++) {
        uint8_t b = (uint8_t)(value >> (8 * i));
        if (pmp_locked(h, i))
          continue;
        b &= 0x9f;
        if ((b & 3) == 2)
          b &= (uint8_t)~2;
        h->pmpcfg[i] = b;
      }
    }
    return 0;
  }
  case 0x3a2:
  case 0x30a:
  case 0x320:
    *old = 0;
    return 0;
  case 0xb00:
  case 0xc00:
    if (csr == 0xc00 && h->priv == 0 && !(h->mcounteren & 1))
      return 1;
    *old = h->mcycle;
    if (write)
      h->mcycle = value;
    return 0;
  case 0xb02:
  case 0xc02:
    if (csr == 0xc02 && h->priv == 0 && !(h->mcounteren & 4))
      return 1;
    *old = h->minstret;
    if (write)
      h->minstret = value - 1;
    return 0;
  case 0xf11:
  case 0xf12:
  case 0xf13:
  case 0xf15:
    *old = 0;
    return 0;
  case 0xf14:
    *old = (uint64_t)hart;
    return 0;
  default:
    break;
  }

  /* hardware performance counters and their events read zero */
  if ((csr >= 0x323 && csr <= 0x33f) || (csr >= 0xb03 && csr <= 0xb1f)) {
    *old = 0;
    return 0;
  }

  if (csr >= 0x3b0 && csr < 0x3b0 + NK_PMP_ENTRIES) {
    int i = csr - 0x3b0;
    *old = pmpaddr_read(h, i);
    if (write) {
      int locked = pmp_locked(h, i) ||
                   (i + 1 < NK_PMP_ENTRIES && pmp_locked(h, i + 1) && (h->pmpcfg[i + 1] & 0x18) == 0x08);
      if (!locked)
        h->pmpaddr[i] = value & ((1ull << (NK_PADDR_BITS - 2)) - 1);
    }
    return 0;
  }
  if (csr >= 0x3b0 + NK_PMP_ENTRIES && csr <= 0x3ef) {
    *old = 0;
    return 0;
  }
  return 1;
}

/* ==========================================================================
 * Arithmetic helpers
 * ========================================================================== */

static uint64_t mulhu64(uint64_t a, uint64_t b)
{
  uint64_t al = a & 0xffffffffull, ah = a >> 32;
  uint64_t bl = b & 0xffffffffull, bh = b >> 32;
  uint64_t ll = al * bl, lh = al * bh, hl = ah * bl, hh = ah * bh;
  uint64_t mid = (ll >> 32) + (lh & 0xffffffffull) + (hl & 0xffffffffull);
  return hh + (lh >> 32) + (hl >> 32) + (mid >> 32);
}

static uint64_t mulh64(int64_t a, int64_t b)
{
  uint64_t r = mulhu64((uint64_t)a, (uint64_t)b);
  if (a < 0)
    r -= (uint64_t)b;
  if (b < 0)
    r -= (uint64_t)a;
  return r;
}

static uint64_t mulhsu64(int64_t a, uint64_t b)
{
  uint64_t r = mulhu64((uint64_t)a, b);
  if (a < 0)
    r -= b;
  return r;
}

static uint64_t div64(int64_t a, int64_t b)
{
  if (b == 0)
    return ~0ull;
  if (a == INT64_MIN && b == -1)
    return (uint64_t)a;
  return (uint64_t)(a / b);
}

static uint64_t rem64(int64_t a, int64_t b)
{
  if (b == 0)
    return (uint64_t)a;
  if (a == INT64_MIN && b == -1)
    return 0;
  return (uint64_t)(a % b);
}

static uint64_t divu64(uint64_t a, uint64_t b) { return b ? a / b : ~0ull; }
static uint64_t remu64(uint64_t a, uint64_t b) { return b ? a % b : a; }

/* ==========================================================================
 * Instruction step
 * ========================================================================== */

static int amo_op(uint32_t funct5)
{
  switch (funct5) {
  case 0x01: return NK_MOP_AMOSWAP;
  case 0x00: return NK_MOP_AMOADD;
  case 0x04: return NK_MOP_AMOXOR;
  case 0x0c: return NK_MOP_AMOAND;
  case 0x08: return NK_MOP_AMOOR;
  case 0x10: return NK_MOP_AMOMIN;
  case 0x14: return NK_MOP_AMOMAX;
  case 0x18: return NK_MOP_AMOMINU;
  case 0x1c: return NK_MOP_AMOMAXU;
  case 0x02: return NK_MOP_LR;
  case 0x03: return NK_MOP_SC;
  default:   return -1;
  }
}

static void write_rd(nk_hart_t *h, nk_commit_t *c, int rd, uint64_t value)
{
  if (rd == 0)
    return;
  h->x[rd] = value;
  c->rd_valid = 1;
  c->rd = rd;
  c->rd_value = value;
}

static void check_jump(exc_t *e, uint64_t target)
{
  if (target & 3)
    raise(e, NK_CAUSE_FETCH_MISALIGNED, target);
}

/* Scalar registers an instruction reads or writes. Fields that hold an
 * immediate or a vector register number are left out, since the core does
 * not stall on them. */
static uint32_t scalar_registers(uint32_t insn)
{
  uint32_t rs1 = 1u << RS1(insn);
  uint32_t rs2 = 1u << RS2(insn);
  uint32_t rd = 1u << RD(insn);
  int f3 = FUNCT3(insn);

  switch (OPC(insn)) {
  case 0x37:
  case 0x17:
  case 0x6f:
    return rd;
  case 0x67:
  case 0x03:
  case 0x13:
  case 0x1b:
    return rs1 | rd;
  case 0x63:
  case 0x23:
    return rs1 | rs2;
  case 0x0f:
    return 0;
  case 0x73:
    if (f3 == 0)
      return 0;
    return (f3 < 4 ? rs1 : 0) | rd;
  case 0x07:
  case 0x27:
    /* vector loads and stores: the base, and the stride of a strided one */
    return rs1 | (((insn >> 26) & 3) == 2 ? rs2 : 0);
  case 0x57:
    if (f3 == 7) {
      if (!(insn >> 31))
        return rs1 | rd;
      if (((insn >> 30) & 3) == 3)
        return rd;
      return rs1 | rs2 | rd;
    }
    if (f3 == 2 && (insn >> 26) == 0x10)
      return rd;
    return f3 == 4 || f3 == 6 ? rs1 : 0;
  default:
    return rs1 | rs2 | rd;
  }
}

int nk_hart_step(nk_model_t *m, int hart, nk_commit_t *c)
{
  nk_hart_t *h = &m->hart[hart];
  exc_t e = {0, 0, 0};
  uint64_t pc = h->pc;
  uint64_t npc = pc + 4;
  uint32_t insn = 0;

  memset(c, 0, sizeof *c);
  c->hart = hart;
  c->pc = pc;
  c->priv = h->priv;
  h->wfi = 0;
  h->mcycle++;

  /* fetch */
  if (pc >= NK_PADDR_LIMIT || !nk_mem_is_backed(pc, 4) ||
      !nk_pmp_allows(h, pc, 4, NK_ACC_FETCH, h->priv) ||
      !nk_window_allows(m, hart, pc, 4, NK_ACC_FETCH) || nk_bus_error(m, pc)) {
    raise(&e, NK_CAUSE_FETCH_ACCESS, pc);
  } else {
    insn = (uint32_t)nk_mem_peek(m, pc, 4);
  }
  c->insn = insn;

  uint64_t *x = h->x;
  uint64_t a = x[RS1(insn)];
  uint64_t b = x[RS2(insn)];
  int rd = RD(insn);
  int f3 = FUNCT3(insn);
  uint32_t f7 = FUNCT7(insn);
  int illegal = 0;

  if (!e.trap && (h->pending_rd & scalar_registers(insn) & ~1u)) {
    /* the design stalls in ID on a pending register, so the home must have
       performed the load before this instruction can retire */
    if (m->log)
      fprintf(m->log, "hart %d: pc 0x%llx retired with a register still awaiting its home\n",
              hart, (unsigned long long)pc);
    m->mismatches++;
  }

  if (!e.trap) {
    switch (OPC(insn)) {
    case 0x37:
      write_rd(h, c, rd, (uint64_t)imm_u(insn));
      break;
    case 0x17:
      write_rd(h, c, rd, pc + (uint64_t)imm_u(insn));
      break;
    case 0x6f:
      npc = pc + (uint64_t)imm_j(insn);
      check_jump(&e, npc);
      if (!e.trap)
        write_rd(h, c, rd, pc + 4);
      break;
    case 0x67:
      if (f3) {
        illegal = 1;
        break;
      }
      npc = (a + (uint64_t)imm_i(insn)) & ~1ull;
      check_jump(&e, npc);
      if (!e.trap)
        write_rd(h, c, rd, pc + 4);
      break;
    case 0x63: {
      int take;
      switch (f3) {
      case 0: take = a == b; break;
      case 1: take = a != b; break;
      case 4: take = (int64_t)a < (int64_t)b; break;
      case 5: take = (int64_t)a >= (int64_t)b; break;
      case 6: take = a < b; break;
      case 7: take = a >= b; break;
      default: illegal = 1; take = 0; break;
      }
      if (take) {
        npc = pc + (uint64_t)imm_b(insn);
        check_jump(&e, npc);
      }
      break;
    }
    case 0x03: {
      static const int sizes[8] = {1, 2, 4, 8, 1, 2, 4, 0};
      int size = sizes[f3];
      if (!size) {
        illegal = 1;
        break;
      }
      uint64_t addr = a + (uint64_t)imm_i(insn);
      int cause = check_access(m, hart, addr, size, NK_ACC_LOAD, 0);
      c->mem_valid = 1;
      c->mem_addr = addr;
      if (cause) {
        raise(&e, (uint64_t)cause, addr);
        break;
      }
      uint64_t v;
      int known = perform_or_queue(m, hart, NK_MOP_READ, addr, size, 0, rd, f3 < 4, &v);
      if (known) {
        write_rd(h, c, rd, v);
        c->nondet = known == 2;
        if (known == 2 && rd)
          h->nondet_rd |= 1u << rd;
      } else if (rd) {
        c->rd_valid = 1;
        c->rd = rd;
        c->rd_pending = 1;
      }
      break;
    }
    case 0x23: {
      int size = 1 << (f3 & 3);
      if (f3 > 3) {
        illegal = 1;
        break;
      }
      uint64_t addr = a + (uint64_t)imm_s(insn);
      int cause = check_access(m, hart, addr, size, NK_ACC_STORE, 0);
      c->mem_valid = 1;
      c->mem_addr = addr;
      c->mem_store = 1;
      c->mem_wdata = nk_extend(b, size, 0);
      if (cause) {
        raise(&e, (uint64_t)cause, addr);
        break;
      }
      uint64_t unused;
      perform_or_queue(m, hart, NK_MOP_WRITE, addr, size, nk_extend(b, size, 0), 0, 0, &unused);
      break;
    }
    case 0x13: {
      int64_t imm = imm_i(insn);
      unsigned shamt = (insn >> 20) & 0x3f;
      uint64_t v = 0;
      switch (f3) {
      case 0: v = a + (uint64_t)imm; break;
      case 2: v = (int64_t)a < imm; break;
      case 3: v = a < (uint64_t)imm; break;
      case 4: v = a ^ (uint64_t)imm; break;
      case 6: v = a | (uint64_t)imm; break;
      case 7: v = a & (uint64_t)imm; break;
      case 1:
        if ((insn >> 26) != 0)
          illegal = 1;
        v = a << shamt;
        break;
      case 5:
        if ((insn >> 26) == 0)
          v = a >> shamt;
        else if ((insn >> 26) == 0x10)
          v = (uint64_t)((int64_t)a >> shamt);
        else
          illegal = 1;
        break;
      }
      if (!illegal)
        write_rd(h, c, rd, v);
      break;
    }
    case 0x1b: {
      unsigned shamt = (insn >> 20) & 0x1f;
      uint64_t v = 0;
      switch (f3) {
      case 0: v = sext32(a + (uint64_t)imm_i(insn)); break;
      case 1:
        if (f7 != 0)
          illegal = 1;
        v = sext32((uint32_t)a << shamt);
        break;
      case 5:
        if (f7 == 0)
          v = sext32((uint32_t)a >> shamt);
        else if (f7 == 0x20)
          v = sext32((uint64_t)(int64_t)((int32_t)a >> shamt));
        else
          illegal = 1;
        break;
      default: illegal = 1; break;
      }
      if (!illegal)
        write_rd(h, c, rd, v);
      break;
    }
    case 0x33: {
      uint64_t v = 0;
      if (f7 == 1) {
        switch (f3) {
        case 0: v = a * b; break;
        case 1: v = mulh64((int64_t)a, (int64_t)b); break;
        case 2: v = mulhsu64((int64_t)a, b); break;
        case 3: v = mulhu64(a, b); break;
        case 4: v = div64((int64_t)a, (int64_t)b); break;
        case 5: v = divu64(a, b); break;
        case 6: v = rem64((int64_t)a, (int64_t)b); break;
        case 7: v = remu64(a, b); break;
        }
      } else if (f7 == 0) {
        switch (f3) {
        case 0: v = a + b; break;
        case 1: v = a << (b & 63); break;
        case 2: v = (int64_t)a < (int64_t)b; break;
        case 3: v = a < b; break;
        case 4: v = a ^ b; break;
        case 5: v = a >> (b & 63); break;
        case 6: v = a | b; break;
        case 7: v = a & b; break;
        }
      } else if (f7 == 0x20 && f3 == 0) {
        v = a - b;
      } else if (f7 == 0x20 && f3 == 5) {
        v = (uint64_t)((int64_t)a >> (b & 63));
      } else {
        illegal = 1;
      }
      if (!illegal)
        write_rd(h, c, rd, v);
      break;
    }
    case 0x3b: {
      uint64_t v = 0;
      int32_t sa = (int32_t)a, sb = (int32_t)b;
      uint32_t ua = (uint32_t)a, ub = (uint32_t)b;
      if (f7 == 1) {
        switch (f3) {
        case 0: v = sext32((uint64_t)(ua * ub)); break;
        case 4:
          v = ub == 0 ? ~0ull : (sa == INT32_MIN && sb == -1) ? sext32((uint32_t)sa)
                                                               : sext32((uint32_t)(sa / sb));
          break;
        case 5: v = ub == 0 ? ~0ull : sext32(ua / ub); break;
        case 6:
          v = ub == 0 ? sext32(ua) : (sa == INT32_MIN && sb == -1) ? 0
                                                                   : sext32((uint32_t)(sa % sb));
          break;
        case 7: v = ub == 0 ? sext32(ua) : sext32(ua % ub); break;
        default: illegal = 1; break;
        }
      } else if (f7 == 0) {
        switch (f3) {
        case 0: v = sext32(ua + ub); break;
        case 1: v = sext32(ua << (ub & 31)); break;
        case 5: v = sext32(ua >> (ub & 31)); break;
        default: illegal = 1; break;
        }
      } else if (f7 == 0x20 && f3 == 0) {
        v = sext32(ua - ub);
      } else if (f7 == 0x20 && f3 == 5) {
        v = sext32((uint32_t)(sa >> (ub & 31)));
      } else {
        illegal = 1;
      }
      if (!illegal)
        write_rd(h, c, rd, v);
      break;
    }
    case 0x2f: {
      int op = amo_op(insn >> 27);
      int size = f3 == 2 ? 4 : f3 == 3 ? 8 : 0;
      if (op < 0 || !size || (op == NK_MOP_LR && RS2(insn) != 0)) {
        illegal = 1;
        break;
      }
      uint64_t addr = a;
      int access = op == NK_MOP_LR ? NK_ACC_LOAD : NK_ACC_STORE;
      int cause = check_access(m, hart, addr, size, access, op >= NK_MOP_AMOSWAP ? 2 : 1);
      c->mem_valid = 1;
      c->mem_addr = addr;
      c->mem_store = op != NK_MOP_LR;
      c->mem_wdata = nk_extend(b, size, 0);
      /* An SC that the core fails locally sends no request, but the tile
         port still checks it, so it faults as any other SC would. */
      if (op == NK_MOP_SC && !cause && !sc_sent(m, hart, addr)) {
        h->sc_either = 1;
        if (m->opt.ordered && nk_mem_is_smem(addr) && !h->sc_open)
          nk_order_local_sc(m, hart, addr);
        write_rd(h, c, rd, 1);
        break;
      }
      if (cause) {
        raise(&e, (uint64_t)cause, addr);
        break;
      }
      if (op == NK_MOP_SC)
        h->sc_either = 1;
      if (op == NK_MOP_LR) {
        h->lr_valid = 1;
        h->lr_addr = addr;
        h->sc_either = 0;
        h->sc_open = 0;
      }
      uint64_t v;
      if (perform_or_queue(m, hart, op, addr, size, nk_extend(b, size, 0), rd, 1, &v)) {
        write_rd(h, c, rd, v);
      } else if (rd) {
        c->rd_valid = 1;
        c->rd = rd;
        c->rd_pending = 1;
      }
      break;
    }
    case 0x0f:
      if (f3 != 0 && f3 != 1)
        illegal = 1;
      break;
    case 0x73: {
      uint32_t csr = insn >> 20;
      if (f3 == 0) {
        if (insn == 0x00000073) {
          raise(&e, h->priv == 3 ? NK_CAUSE_ECALL_M : NK_CAUSE_ECALL_U, 0);
        } else if (insn == 0x00100073) {
          raise(&e, NK_CAUSE_BREAKPOINT, pc);
        } else if (insn == 0x30200073) {
          if (h->priv != 3) {
            illegal = 1;
            break;
          }
          uint64_t st = h->mstatus;
          int mpp = (int)((st & MSTATUS_MPP) >> 11);
          st = (st & ~MSTATUS_MIE) | ((st & MSTATUS_MPIE) ? MSTATUS_MIE : 0);
          st |= MSTATUS_MPIE;
          st &= ~MSTATUS_MPP;
          if (mpp != 3)
            st &= ~MSTATUS_MPRV;
          h->mstatus = st;
          h->priv = mpp;
          h->lr_valid = 0;
          npc = h->mepc;
        } else if (insn == 0x10500073) {
          if (h->priv != 3 && (h->mstatus & MSTATUS_TW)) {
            illegal = 1;
            break;
          }
          h->wfi = 1;
        } else {
          illegal = 1;
        }
        break;
      }
      if (f3 == 4) {
        illegal = 1;
        break;
      }
      uint64_t src = (f3 & 4) ? (uint64_t)RS1(insn) : a;
      int write = 1;
      uint64_t old = 0, nv = 0;
      int op3 = f3 & 3;
      if (op3 != 1 && RS1(insn) == 0)
        write = 0;
      if (csr_access(m, hart, (int)csr, &old, 0, 0)) {
        illegal = 1;
        break;
      }
      if (op3 == 1)
        nv = src;
      else if (op3 == 2)
        nv = old | src;
      else
        nv = old & ~src;
      if (write && csr_access(m, hart, (int)csr, &old, 1, nv)) {
        illegal = 1;
        break;
      }
      /* cycle counts and the interrupt lines from nk_part follow the
         design's timing, so their reads take the design's value */
      if (csr == 0xb00 || csr == 0xc00 || csr == 0x344)
        c->nondet = 1;
      write_rd(h, c, rd, old);
      break;
    }
    case 0x57:
    case 0x07:
    case 0x27: {
      if (!(h->mstatus & MSTATUS_VS)) {
        illegal = 1;
        break;
      }
      int r = nk_vec_execute(m, hart, insn, c);
      if (r < 0) {
        illegal = 1;
      } else if (r > 0) {
        raise(&e, (uint64_t)r, c->mem_addr);
      } else {
        h->mstatus |= MSTATUS_VS;
      }
      break;
    }
    default:
      illegal = 1;
      break;
    }
  }

  if (illegal)
    raise(&e, NK_CAUSE_ILLEGAL, m->opt.illegal_tval ? insn : 0);

  x[0] = 0;
  if (e.trap) {
    if (c->rd_valid && !c->rd_pending) {
      /* nothing architectural was written by a trapping instruction */
      c->rd_valid = 0;
    }
    c->trap = 1;
    c->cause = e.cause;
    c->tval = e.tval;
    h->pc = pc;
    nk_hart_trap(m, h, e.cause, e.tval);
    return 1;
  }
  if (c->rd_valid)
    h->rd_pc[c->rd] = pc;
  h->pc = npc;
  h->minstret++;
  return 0;
}

/* ==========================================================================
 * Commit log
 * ========================================================================== */

void nk_commit_print(FILE *f, const nk_commit_t *c)
{
  fprintf(f, "core %2d: %d 0x%016llx (0x%08x)", c->hart, c->priv, (unsigned long long)c->pc,
          c->insn);
  if (c->trap) {
    fprintf(f, " trap 0x%016llx tval 0x%016llx\n", (unsigned long long)c->cause,
            (unsigned long long)c->tval);
    return;
  }
  if (c->rd_valid && c->rd_pending)
    fprintf(f, " x%-2d pending", c->rd);
  else if (c->rd_valid)
    fprintf(f, " x%-2d 0x%016llx", c->rd, (unsigned long long)c->rd_value);
  if (c->mem_valid)
    fprintf(f, " mem 0x%010llx", (unsigned long long)c->mem_addr);
  fprintf(f, "\n");
}
