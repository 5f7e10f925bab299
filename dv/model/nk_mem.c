/* ==========================================================================
 * nk_mem.c : memory image, address map, firewalls and nk_part
 * ========================================================================== */
#include <stdlib.h>
#include <string.h>

#include "nk_model.h"

nk_model_t *nk_m;

/* ==========================================================================
 * Sparse memory image
 * ========================================================================== */

static uint8_t *page_lookup(nk_model_t *m, uint64_t number, int create)
{
  uint64_t slot = (number * 0x9e3779b97f4a7c15ull) >> 48;

  for (uint32_t probe = 0; probe < NK_PAGE_SLOTS; probe++) {
    nk_page_t *p = &m->pages[(slot + probe) % NK_PAGE_SLOTS];
    if (p->bytes && p->number == number)
      return p->bytes;
    if (!p->bytes) {
      if (!create)
        return NULL;
      p->number = number;
      p->bytes = calloc(1, NK_PAGE_BYTES);
      return p->bytes;
    }
  }
  fprintf(stderr, "nk_model: memory image full\n");
  exit(2);
}

int nk_mem_is_smem(uint64_t addr)
{
  return addr >= NK_SMEM_BASE && addr < NK_SMEM_BASE + NK_SMEM_SIZE;
}

int nk_mem_is_dram(uint64_t addr)
{
  return addr >= NK_DRAM_BASE && addr < NK_PADDR_LIMIT;
}

int nk_mem_is_ctrl(uint64_t addr)
{
  return addr >= NK_CTRL_BASE && addr < NK_CTRL_BASE + NK_CTRL_SIZE;
}

int nk_mem_is_backed(uint64_t addr, uint64_t len)
{
  uint64_t last = addr + len - 1;

  if (last < addr)
    return 0;
  if (nk_mem_is_smem(addr))
    return nk_mem_is_smem(last);
  if (nk_mem_is_dram(addr))
    return nk_mem_is_dram(last);
  return 0;
}

static uint8_t *byte_ptr(nk_model_t *m, uint64_t addr, int create)
{
  if (nk_mem_is_smem(addr))
    return &m->smem[addr - NK_SMEM_BASE];

  uint8_t *page = page_lookup(m, addr >> NK_PAGE_BITS, create);
  return page ? &page[addr & (NK_PAGE_BYTES - 1)] : NULL;
}

void nk_mem_write_bytes(nk_model_t *m, uint64_t addr, const uint8_t *src, uint64_t len)
{
  for (uint64_t i = 0; i < len; i++) {
    *byte_ptr(m, addr + i, 1) = src[i];
    if (nk_mem_is_smem(addr + i))
      m->smem_written[(addr + i - NK_SMEM_BASE) >> 3] |= (uint8_t)(1u << ((addr + i) & 7));
  }
}

void nk_mem_read_bytes(nk_model_t *m, uint64_t addr, uint8_t *dst, uint64_t len)
{
  for (uint64_t i = 0; i < len; i++) {
    uint8_t *p = byte_ptr(m, addr + i, 0);
    dst[i] = p ? *p : 0;
  }
}

uint64_t nk_mem_peek(nk_model_t *m, uint64_t addr, int size)
{
  uint8_t buf[8];
  uint64_t value = 0;

  nk_mem_read_bytes(m, addr, buf, (uint64_t)size);
  for (int i = size - 1; i >= 0; i--)
    value = (value << 8) | buf[i];
  return value;
}

void nk_mem_poke(nk_model_t *m, uint64_t addr, int size, uint64_t value)
{
  uint8_t buf[8];

  for (int i = 0; i < size; i++)
    buf[i] = (uint8_t)(value >> (8 * i));
  nk_mem_write_bytes(m, addr, buf, (uint64_t)size);
}

int nk_mem_has_page(nk_model_t *m, uint64_t addr)
{
  return page_lookup(m, addr >> NK_PAGE_BITS, 0) != NULL;
}

/* Walks the DRAM pages in slot order; tile memory is compared separately. */
int nk_mem_page_next(nk_model_t *m, uint64_t *cursor, uint64_t *page_addr, const uint8_t **bytes)
{
  while (*cursor < NK_PAGE_SLOTS) {
    nk_page_t *p = &m->pages[(*cursor)++];
    if (p->bytes) {
      *page_addr = p->number << NK_PAGE_BITS;
      *bytes = p->bytes;
      return 1;
    }
  }
  return 0;
}

/* ==========================================================================
 * Partition windows
 * ========================================================================== */

int nk_window_allows(nk_model_t *m, int hart, uint64_t addr, uint64_t len, int access)
{
  const nk_part_t *p = &m->part[m->tile_part[hart] & (NK_PARTS - 1)];
  uint32_t need = access == NK_ACC_FETCH ? 4u : access == NK_ACC_STORE ? 2u :
                  access == NK_ACC_AMO ? 3u : 1u;
  uint64_t first = addr >> NK_PAGE_BITS;
  uint64_t last = (addr + len - 1) >> NK_PAGE_BITS;

  for (int w = 0; w < NK_WINDOWS; w++) {
    const nk_window_t *win = &p->win[w];
    if ((win->perm & need) == need && first >= win->base && last <= win->limit)
      return 1;
  }
  return 0;
}

/* ==========================================================================
 * PMP, eight entries at 8-byte granularity
 * ========================================================================== */

#define PMP_R     0x01
#define PMP_W     0x02
#define PMP_X     0x04
#define PMP_A     0x18
#define PMP_TOR   0x08
#define PMP_NA4   0x10
#define PMP_NAPOT 0x18
#define PMP_L     0x80

int nk_pmp_allows(nk_hart_t *h, uint64_t addr, uint64_t len, int access, int priv)
{
  uint64_t last = addr + len - 1;

  for (int i = 0; i < NK_PMP_ENTRIES; i++) {
    uint8_t cfg = h->pmpcfg[i];
    uint64_t lo, hi;

    switch (cfg & PMP_A) {
    case PMP_TOR:
      lo = i ? h->pmpaddr[i - 1] << 2 : 0;
      hi = h->pmpaddr[i] << 2;
      lo &= ~7ull;
      hi &= ~7ull;
      if (hi <= lo)
        continue;
      hi -= 1;
      break;
    case PMP_NA4:
      lo = h->pmpaddr[i] << 2;
      hi = lo + 3;
      break;
    case PMP_NAPOT: {
      uint64_t a = h->pmpaddr[i];
      uint64_t ones = 0;
      while (ones < 54 && ((a >> ones) & 1))
        ones++;
      uint64_t size = 8ull << ones;
      lo = (a << 2) & ~(size - 1);
      hi = lo + size - 1;
      break;
    }
    default:
      continue;
    }

    int hit_first = addr >= lo && addr <= hi;
    int hit_last = last >= lo && last <= hi;
    if (!hit_first && !hit_last)
      continue;

    /* a partial match fails whatever the permissions */
    if (!(hit_first && hit_last))
      return 0;
    if (priv == 3 && !(cfg & PMP_L))
      return 1;
    uint8_t need = access == NK_ACC_FETCH ? PMP_X : access == NK_ACC_STORE ? PMP_W :
                   access == NK_ACC_AMO ? (PMP_R | PMP_W) : PMP_R;
    return (cfg & need) == need;
  }
  return priv == 3;
}

/* ==========================================================================
 * nk_part hart-visible registers
 * ========================================================================== */

#define NK_ERR_DEPTH 8

static void log_error(nk_model_t *m)
{
  if (m->err_count < NK_ERR_DEPTH)
    m->err_count++;
  else if (m->err_dropped < 255)
    m->err_dropped++;
}

static void log_hart_reg_error(nk_model_t *m, int hart)
{
  log_error(m);
  m->err_hart_reg |= 1u << hart;
}

static int same_partition(nk_model_t *m, int a, int b)
{
  return m->tile_part[a] == m->tile_part[b];
}

static void barrier_arrive(nk_model_t *m, int hart, int group)
{
  uint32_t mask = m->barrier_mask[group];

  if (!(mask & (1u << hart))) {
    log_hart_reg_error(m, hart);
    return;
  }
  m->barrier_arrived[group] |= 1u << hart;
  if (m->barrier_arrived[group] == mask) {
    m->barrier_arrived[group] = 0;
    for (int t = 0; t < NK_HARTS; t++)
      if (mask & (1u << t))
        m->hart[t].mip_soft |= 1ull << NK_IRQ_BARRIER;
  }
}

/* Any access the rules do not list reads zero, does nothing and is logged. */
uint64_t nk_ctrl_read(nk_model_t *m, int hart, uint64_t offset, int size)
{
  if (offset >= NK_HR_MTIME && offset < NK_HR_MTIME + 8 && (size == 8 || size == 4)) {
    if (size == 8 && offset == NK_HR_MTIME)
      return m->mtime;
    if (size == 4)
      return (m->mtime >> (8 * (offset - NK_HR_MTIME))) & 0xffffffffull;
  } else if (offset < NK_HR_MSIP + 4 * NK_HARTS) {
    int target = (int)(offset >> 2);
    if (size == 4 && same_partition(m, hart, target))
      return (m->msip >> target) & 1;
  } else if (offset >= NK_HR_SAFE_CAUSE && offset <= NK_HR_HIST_WRPTR && size == 4 &&
             m->tile_part[hart] == m->safety_part) {
    if (offset == NK_HR_SAFE_CAUSE)
      return (m->err_count ? 1u : 0u) | m->irq_sticky;
    if (offset == NK_HR_HIST_RDPTR)
      return m->hist_rdptr;
    if (offset == NK_HR_HIST_WRPTR)
      return 0;
  } else if (offset >= NK_HR_MTIMECMP && offset < NK_HR_MTIMECMP + 8 * NK_HARTS) {
    int target = (int)((offset - NK_HR_MTIMECMP) >> 3);
    unsigned shift = 8 * (unsigned)((offset - NK_HR_MTIMECMP) & 7);
    if (target == hart && size == 8)
      return m->mtimecmp[target];
    if (target == hart && size == 4)
      return (m->mtimecmp[target] >> shift) & 0xffffffffull;
  }
  log_hart_reg_error(m, hart);
  return 0;
}

void nk_ctrl_write(nk_model_t *m, int hart, uint64_t offset, int size, uint64_t value)
{
  if (offset < NK_HR_MSIP + 4 * NK_HARTS) {
    int target = (int)(offset >> 2);
    if (size == 4 && same_partition(m, hart, target)) {
      if (value & 1)
        m->msip |= 1u << target;
      else
        m->msip &= ~(1u << target);
      return;
    }
  } else if (offset >= NK_HR_MTIMECMP && offset < NK_HR_MTIMECMP + 8 * NK_HARTS) {
    int target = (int)((offset - NK_HR_MTIMECMP) >> 3);
    unsigned shift = 8 * (unsigned)((offset - NK_HR_MTIMECMP) & 7);
    if (target == hart && size == 8) {
      m->mtimecmp[target] = value;
      return;
    }
    if (target == hart && size == 4) {
      uint64_t keep = ~(0xffffffffull << shift);
      m->mtimecmp[target] = (m->mtimecmp[target] & keep) | ((value & 0xffffffffull) << shift);
      return;
    }
  } else if (offset >= NK_HR_ARRIVE && offset < NK_HR_ARRIVE + 4 * NK_BARRIERS && size == 4) {
    barrier_arrive(m, hart, (int)((offset - NK_HR_ARRIVE) >> 2));
    return;
  } else if ((offset == NK_HR_SAFE_CLEAR || offset == NK_HR_HIST_RDPTR) && size == 4 &&
             m->tile_part[hart] == m->safety_part) {
    if (offset == NK_HR_SAFE_CLEAR)
      m->irq_sticky &= ~((uint32_t)value & 0x3eu);
    else
      m->hist_rdptr = (uint32_t)value;
    return;
  }
  log_hart_reg_error(m, hart);
}

/* ==========================================================================
 * Configuration port (the SoC side of nk_part)
 * ========================================================================== */

#define CR_FETCH_EN     0x0010u
#define CR_PRESCALE     0x0014u
#define CR_MTIME_LO     0x0018u
#define CR_MTIME_HI     0x001cu
#define CR_IRQ_ENABLE   0x0024u
#define CR_SAFE_ENABLE  0x0028u
#define CR_ERR_STATUS   0x0040u
#define CR_ERR_POP      0x0050u
#define CR_BARRIER_MASK 0x0080u
#define CR_BOOT_ADDR    0x0100u
#define CR_TILE_PART    0x1000u
#define CR_SAFETY_PART  0x1004u
#define CR_COMMIT       0x1008u
#define CR_PART_SHADOW  0x1100u
#define PR_WIN_BASE     0x00u
#define PR_WIN_LIMIT    0x04u
#define PR_WIN_PERM     0x08u

static nk_part_t shadow_part[NK_PARTS];
static uint32_t shadow_tile_part;
static uint8_t shadow_safety_part;

/* A commit written but not yet copied, with the shadow as it was then:
   shadow writes during a commit take effect at the next one. */
static int       commit_pending;
static uint32_t  commit_mask;
static nk_part_t commit_part[NK_PARTS];
static uint32_t  commit_tile_part;
static uint8_t   commit_safety_part;

static void commit_copy(nk_model_t *m, uint32_t value, const nk_part_t *part, uint32_t tile_part,
                        uint8_t safety_part)
{
  for (int p = 0; p < NK_PARTS; p++)
    if (value & (1u << p))
      m->part[p] = part[p];
  if ((value & (1u << m->safety_part)) || (value & (1u << safety_part)))
    m->safety_part = safety_part;
  for (int t = 0; t < NK_HARTS; t++) {
    int new_part = (int)((tile_part >> (2 * t)) & 3);
    if ((value & (1u << m->tile_part[t])) || (value & (1u << new_part))) {
      m->tile_part[t] = (uint8_t)new_part;
      m->hart[t].sc_either = 1;
    }
  }
}

/* Applies the pending commit; returns 1 when there was one. */
int nk_commit_apply(nk_model_t *m)
{
  if (!commit_pending)
    return 0;
  commit_pending = 0;
  commit_copy(m, commit_mask, commit_part, commit_tile_part, commit_safety_part);
  return 1;
}

void nk_cfg_write(nk_model_t *m, uint32_t offset, uint32_t value)
{
  if (offset == CR_FETCH_EN) {
    /* clearing a bit does not stop a hart that has started */
    for (int t = 0; t < NK_HARTS; t++) {
      if (((value >> t) & 1) && !m->hart[t].enabled) {
        nk_hart_reset(m, t, m->boot_addr[t]);
        m->hart[t].enabled = 1;
      }
    }
    m->fetch_en = value & 0xffffu;
  } else if (offset == CR_IRQ_ENABLE) {
    m->irq_enable = value & 0x3fu;
  } else if (offset == CR_SAFE_ENABLE) {
    m->safe_enable = value & 0x3fu;
  } else if (offset == CR_ERR_POP) {
    if (m->err_count)
      m->err_count--;
    m->err_dropped = 0;
  } else if (offset == CR_SAFETY_PART) {
    shadow_safety_part = (uint8_t)(value & 3u);
  } else if (offset == CR_PRESCALE) {
    m->prescale = value;
  } else if (offset == CR_MTIME_LO) {
    m->mtime = (m->mtime & ~0xffffffffull) | value;
  } else if (offset == CR_MTIME_HI) {
    m->mtime = (m->mtime & 0xffffffffull) | ((uint64_t)value << 32);
  } else if (offset >= CR_BARRIER_MASK && offset < CR_BARRIER_MASK + 4 * NK_BARRIERS) {
    m->barrier_mask[(offset - CR_BARRIER_MASK) >> 2] = value & 0xffffu;
    m->barrier_arrived[(offset - CR_BARRIER_MASK) >> 2] = 0;
  } else if (offset >= CR_BOOT_ADDR && offset < CR_BOOT_ADDR + 8 * NK_HARTS) {
    int t = (int)((offset - CR_BOOT_ADDR) >> 3);
    if (offset & 4)
      m->boot_addr[t] = (m->boot_addr[t] & 0xffffffffull) | ((uint64_t)(value & 0xffu) << 32);
    else
      m->boot_addr[t] = (m->boot_addr[t] & ~0xffffffffull) | (value & ~3u);
  } else if (offset == CR_TILE_PART) {
    shadow_tile_part = value;
  } else if (offset == CR_COMMIT) {
    /* nk_part copies the table only once the involved tiles are quiet; in a
       cluster run the testbench applies it when it sees the copy */
    if (m->opt.commit_at_copy) {
      if (!commit_pending) {
        commit_pending = 1;
        commit_mask = value;
        memcpy(commit_part, shadow_part, sizeof commit_part);
        commit_tile_part = shadow_tile_part;
        commit_safety_part = shadow_safety_part;
      }
    } else {
      commit_copy(m, value, shadow_part, shadow_tile_part, shadow_safety_part);
    }
  } else if (offset >= CR_PART_SHADOW && offset < CR_PART_SHADOW + 0x100 * NK_PARTS) {
    int p = (int)((offset - CR_PART_SHADOW) >> 8);
    uint32_t field = (offset - CR_PART_SHADOW) & 0xffu;
    if (field < 0x80) {
      nk_window_t *w = &shadow_part[p].win[field >> 4];
      switch (field & 0xf) {
      case PR_WIN_BASE:  w->base = value & 0xfffffffu; break;
      case PR_WIN_LIMIT: w->limit = value & 0xfffffffu; break;
      case PR_WIN_PERM:  w->perm = value & 7u; break;
      default: break;
      }
    }
  }
}

uint32_t nk_cfg_read(nk_model_t *m, uint32_t offset)
{
  if (offset == 0x0000u)
    return 0x4e4b0100u;
  if (offset == CR_FETCH_EN)
    return m->fetch_en;
  if (offset == CR_MTIME_LO)
    return (uint32_t)m->mtime;
  if (offset == CR_MTIME_HI)
    return (uint32_t)(m->mtime >> 32);
  if (offset == CR_ERR_STATUS)
    return m->err_count | (m->err_dropped << 8);
  return 0;
}

/* ==========================================================================
 * Time and interrupt lines
 * ========================================================================== */

void nk_model_tick(nk_model_t *m, uint64_t cycles)
{
  for (uint64_t i = 0; i < cycles; i++) {
    if (m->prescale_count >= m->prescale) {
      m->prescale_count = 0;
      m->mtime++;
    } else {
      m->prescale_count++;
    }
  }
}

uint64_t nk_irq_pending(nk_model_t *m, int hart)
{
  uint64_t pending = m->hart[hart].mip_soft;

  if ((m->msip >> hart) & 1)
    pending |= 1ull << NK_IRQ_MSI;
  if (m->mtime >= m->mtimecmp[hart])
    pending |= 1ull << NK_IRQ_MTI;
  uint32_t irq_status = (m->err_count ? 1u : 0u) | m->irq_sticky;
  if (((m->meip >> hart) & 1) ||
      ((irq_status & m->safe_enable) && m->tile_part[hart] == m->safety_part))
    pending |= 1ull << NK_IRQ_MEI;
  return pending;
}

/* ==========================================================================
 * Home operations: reads, writes, AMOs and reservations on 8-byte words
 * ========================================================================== */

uint64_t nk_amo_compute(int op, int size, uint64_t old, uint64_t operand)
{
  int64_t a, b;

  if (size == 4) {
    a = (int32_t)old;
    b = (int32_t)operand;
    old &= 0xffffffffull;
    operand &= 0xffffffffull;
  } else {
    a = (int64_t)old;
    b = (int64_t)operand;
  }
  switch (op) {
  case NK_MOP_AMOSWAP: return operand;
  case NK_MOP_AMOADD:  return old + operand;
  case NK_MOP_AMOXOR:  return old ^ operand;
  case NK_MOP_AMOAND:  return old & operand;
  case NK_MOP_AMOOR:   return old | operand;
  case NK_MOP_AMOMIN:  return a < b ? old : operand;
  case NK_MOP_AMOMAX:  return a > b ? old : operand;
  case NK_MOP_AMOMINU: return old < operand ? old : operand;
  case NK_MOP_AMOMAXU: return old > operand ? old : operand;
  default:             return old;
  }
}

/* ==========================================================================
 * Reservations: one per hart in every tile memory bank
 * ========================================================================== */

int nk_bank_index(uint64_t addr)
{
  uint64_t offset = addr - NK_SMEM_BASE;

  return (int)((offset / NK_TILE_MEM_SIZE) * NK_TILE_BANKS + ((offset >> 3) & (NK_TILE_BANKS - 1)));
}

void nk_resv_set(nk_model_t *m, int hart, uint64_t addr)
{
  if (!nk_mem_is_smem(addr))
    return;
  int bank = nk_bank_index(addr);

  m->resv_valid[hart][bank] = 1;
  m->resv_word[hart][bank] = addr >> 3;
}

void nk_resv_drop(nk_model_t *m, int hart, uint64_t addr)
{
  if (nk_mem_is_smem(addr))
    m->resv_valid[hart][nk_bank_index(addr)] = 0;
}

int nk_resv_held(const nk_model_t *m, int hart, uint64_t addr)
{
  if (!nk_mem_is_smem(addr))
    return 0;
  int bank = nk_bank_index(addr);

  return m->resv_valid[hart][bank] && m->resv_word[hart][bank] == (addr >> 3);
}

/* An SC at its bank: whether it may write. It clears its hart's entry in
   that bank whatever the outcome, and leaves the other banks alone. */
int nk_resv_take(nk_model_t *m, int hart, uint64_t addr)
{
  int held = nk_resv_held(m, hart, addr);

  nk_resv_drop(m, hart, addr);
  return held;
}

/* Every write to a word clears every hart's reservation of it. */
void nk_resv_clear_word(nk_model_t *m, uint64_t addr)
{
  if (!nk_mem_is_smem(addr))
    return;
  int bank = nk_bank_index(addr);
  for (int t = 0; t < NK_HARTS; t++)
    if (m->resv_valid[t][bank] && m->resv_word[t][bank] == (addr >> 3))
      m->resv_valid[t][bank] = 0;
}

uint32_t nk_model_random(nk_model_t *m)
{
  m->random_state = m->random_state * 1664525u + 1013904223u;
  return m->random_state >> 8;
}

static void clear_reservations(nk_model_t *m, uint64_t addr, int size)
{
  for (uint64_t word = addr & ~7ull; word < addr + (uint64_t)size; word += 8)
    nk_resv_clear_word(m, word);
}

static uint64_t home_perform(nk_model_t *m, int hart, int op, uint64_t addr, int size,
                             uint64_t wdata, int *sc_fail);

/* Returns the value read (load, LR, AMO old value); SC returns 0 on success. */
uint64_t nk_home_perform(nk_model_t *m, int hart, int op, uint64_t addr, int size,
                         uint64_t wdata, int *sc_fail)
{
  if (!m->bank_hook || !nk_mem_is_smem(addr))
    return home_perform(m, hart, op, addr, size, wdata, sc_fail);

  uint64_t word = addr & ~7ull;
  uint64_t before = nk_mem_peek(m, word, 8);
  int failed = 0;
  uint64_t value = home_perform(m, hart, op, addr, size, wdata, &failed);
  unsigned mask = 0;
  if (op != NK_MOP_READ && op != NK_MOP_FETCH && op != NK_MOP_LR && !failed)
    mask = ((1u << size) - 1u) << (addr & 7);
  m->bank_hook(m->hook_context, hart, op, word, before, mask, nk_mem_peek(m, word, 8));
  if (sc_fail)
    *sc_fail = failed;
  return value;
}

static uint64_t home_perform(nk_model_t *m, int hart, int op, uint64_t addr, int size,
                             uint64_t wdata, int *sc_fail)
{
  uint64_t old = nk_mem_peek(m, addr, size);

  if (sc_fail)
    *sc_fail = 0;
  switch (op) {
  case NK_MOP_READ:
  case NK_MOP_FETCH:
    return old;
  case NK_MOP_LR:
    nk_resv_set(m, hart, addr);
    return old;
  case NK_MOP_SC:
    if (nk_resv_take(m, hart, addr)) {
      clear_reservations(m, addr, size);
      nk_mem_poke(m, addr, size, wdata);
      return 0;
    }
    if (sc_fail)
      *sc_fail = 1;
    return 1;
  case NK_MOP_WRITE:
    clear_reservations(m, addr, size);
    nk_mem_poke(m, addr, size, wdata);
    return 0;
  default:
    clear_reservations(m, addr, size);
    nk_mem_poke(m, addr, size, nk_amo_compute(op, size, old, wdata));
    return old;
  }
}

/* ==========================================================================
 * DRAM blocks answered with an error response
 * ========================================================================== */

/* A program names two DRAM blocks that answer with an error response at its
 * symbol nk_bus_error_blocks: the first SLVERR, the second DECERR. */
void nk_bus_error_from_elf(nk_model_t *m, const char *path)
{
  uint64_t base;

  if (nk_elf_symbol(path, "nk_bus_error_blocks", &base) && m->bus_errors + 2 <= NK_BUS_ERRORS) {
    m->bus_error_block[m->bus_errors++] = base >> 6;
    m->bus_error_block[m->bus_errors++] = (base >> 6) + 1;
  }
}

int nk_bus_error(nk_model_t *m, uint64_t addr)
{
  for (int i = 0; i < m->bus_errors; i++) {
    if (m->bus_error_block[i] == (addr >> 6)) {
      log_error(m);
      return 1;
    }
  }
  return 0;
}

/* ==========================================================================
 * Model setup
 * ========================================================================== */

void nk_model_reset(nk_model_t *m)
{
  m->mtime = 0;
  m->prescale = 0;
  m->prescale_count = 0;
  m->msip = 0;
  m->meip = 0;
  m->fetch_en = 0;
  m->err_count = 0;
  m->err_dropped = 0;
  m->err_hart_reg = 0;
  m->safe_enable = 0;
  m->irq_sticky = 0;
  m->hist_rdptr = 0;
  m->irq_enable = 0;
  m->safety_part = 0;
  shadow_safety_part = 0;
  m->tohost_written = 0;
  m->tohost_value = 0;
  memset(m->mtimecmp, 0xff, sizeof m->mtimecmp);
  memset(m->barrier_mask, 0, sizeof m->barrier_mask);
  memset(m->barrier_arrived, 0, sizeof m->barrier_arrived);
  memset(m->resv_valid, 0, sizeof m->resv_valid);
  memset(m->tile_part, 0, sizeof m->tile_part);
  memset(m->part, 0, sizeof m->part);
  memset(shadow_part, 0, sizeof shadow_part);
  shadow_tile_part = 0;
  commit_pending = 0;

  /* reset table: one partition open over the whole address space */
  m->part[0].win[0].base = 0;
  m->part[0].win[0].limit = 0xfffffffull;
  m->part[0].win[0].perm = 7;
  shadow_part[0] = m->part[0];

  for (int t = 0; t < NK_HARTS; t++) {
    m->boot_addr[t] = NK_DRAM_BASE;
    nk_hart_reset(m, t, NK_DRAM_BASE);
  }
}

nk_model_t *nk_model_create(void)
{
  nk_model_t *m = calloc(1, sizeof *m);

  m->smem = calloc(1, NK_SMEM_SIZE);
  m->smem_written = calloc(1, NK_SMEM_SIZE / 8);
  m->opt.illegal_tval = 1;
  nk_model_reset(m);
  nk_m = m;
  return m;
}

void nk_model_destroy(nk_model_t *m)
{
  for (uint32_t i = 0; i < NK_PAGE_SLOTS; i++)
    free(m->pages[i].bytes);
  free(m->smem);
  free(m->smem_written);
  free(m);
}
