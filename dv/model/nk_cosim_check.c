/* ==========================================================================
 * nk_cosim_check.c : the DPI comparison path driven by a second model
 * ========================================================================== */
#include <stdlib.h>
#include <string.h>

#include "nk_cosim_check.h"

int      nk_dpi_init(const char *elf, int ordered, int trace);
int      nk_dpi_config_load(const char *elf);
int      nk_dpi_config_offset(int index);
int      nk_dpi_config_value(int index);
long long nk_dpi_entry(void);
void     nk_dpi_cfg_write(int offset, int value);
void     nk_dpi_commit_copied(void);
void     nk_dpi_tick(void);
void     nk_dpi_push_vreq(int hart, long long addr, int bytes, int write);
void     nk_dpi_push_bank(int tile, int bank, int src, int op, int row, int hart, int is_hart,
                          long long before, int wmask, long long after);
void     nk_dpi_push_retire(int hart, long long pc, int insn, int trap, int intr, long long cause,
                            long long tval, int rd_we, int rd, long long rd_data, int rd_late);
void     nk_dpi_push_late(int hart, int rd, long long data);
int      nk_dpi_flush(long long cycle);
long long nk_dpi_mismatches(void);
int      nk_dpi_unperformed(void);
nk_model_t *nk_dpi_model(void);

#define EVENTS   8192
#define EV_VREQ   0
#define EV_BANK   1
#define EV_RETIRE 2
#define EV_LATE   3

/* For bank events, rd_we marks an access of nk_vlsu. */
typedef struct {
  int       used;
  int       kind;
  uint64_t  due;
  uint64_t  seq;
  int       hart;
  int       op;
  uint64_t  word;
  uint64_t  before;
  uint64_t  after;
  unsigned  mask;
  nk_commit_t commit;
  int       rd_we;
  int       rd_late;
  int       vstore;     /* bank access or retirement of a vector store */
  int       vmem;       /* the same of any vector memory instruction */
  int       atomic;     /* bank access of an LR, SC or AMO */
  uint64_t  inst;       /* step that made the event */
  uint64_t  lo;         /* byte range of a vector memory instruction */
  uint64_t  hi;
} event_t;

static event_t  events[EVENTS];
static uint64_t event_seq;
static uint64_t step_count;
static uint64_t last_bank_due;
static uint64_t last_retire_due[NK_HARTS];
static uint32_t late_pending[NK_HARTS];
static int      stores_pending[NK_HARTS];
static uint32_t rng = 0x9e3779b9u;

/* bank accesses of the step in progress */
static event_t  step_banks[256];
static int      step_bank_count;
static int      step_vector;

static uint32_t next_random(void)
{
  rng = rng * 1664525u + 1013904223u;
  return rng >> 8;
}

static event_t *new_event(int kind, uint64_t due)
{
  for (int i = 0; i < EVENTS; i++) {
    if (!events[i].used) {
      memset(&events[i], 0, sizeof events[i]);
      events[i].used = 1;
      events[i].kind = kind;
      events[i].due = due;
      events[i].seq = event_seq++;
      return &events[i];
    }
  }
  fprintf(stderr, "nk_cosim_check: event list full\n");
  exit(2);
}

/* Vector instructions touch a word once per bank access, as nk_vlsu does. */
static void bank_hook(void *context, int hart, int op, uint64_t word, uint64_t before,
                      unsigned mask, uint64_t after)
{
  (void)context;
  if (step_vector) {
    for (int i = 0; i < step_bank_count; i++) {
      event_t *e = &step_banks[i];
      if (e->word == word && e->op == op) {
        e->mask |= mask;
        e->after = after;
        return;
      }
    }
  }
  if (step_bank_count < 256) {
    event_t *e = &step_banks[step_bank_count++];
    e->hart = hart;
    e->op = op;
    e->word = word;
    e->before = before;
    e->after = after;
    e->mask = mask;
  }
}

static uint32_t registers_used(uint32_t insn)
{
  return ((1u << ((insn >> 7) & 31)) | (1u << ((insn >> 15) & 31)) | (1u << ((insn >> 20) & 31))) &
         ~1u;
}

static int is_late_kind(uint32_t insn, int banked)
{
  uint32_t opcode = insn & 0x7f;
  if (opcode == 0x03)
    return 1;
  if (opcode == 0x2f)
    return banked || ((insn >> 27) != 0x03);
  if (opcode == 0x57 && ((insn >> 12) & 7) == 2 && (insn >> 26) == 0x10)
    return 1;
  return 0;
}

/* ==========================================================================
 * Vector ranges of the scalar load rule
 * ========================================================================== */

static int mask_bit(const nk_hart_t *h, uint64_t i)
{
  return (h->vreg[0][(i / 8) % NK_VLENB] >> (i % 8)) & 1;
}

/* The bytes that a vector memory instruction adds to its kind's range, from
 * the hart's state before the step. A unit-stride access spans its elements
 * from vstart on, masked-off ones included; a strided or indexed load spans
 * the active elements it reads; a strided or indexed store, an access that
 * reaches 2^40 and one that joins nothing yet stand for the whole space. */
static void vector_range(const nk_hart_t *h, uint32_t insn, uint64_t *lo, uint64_t *hi)
{
  int width = (insn >> 12) & 7;
  int mop = (insn >> 26) & 3;
  int field = (insn >> 20) & 31;
  int masked = !((insn >> 25) & 1);
  int nf = (int)(insn >> 29) + 1;
  int store = (insn & 0x7f) == 0x27;
  int eb = width == 0 ? 1 : width == 5 ? 2 : width == 6 ? 4 : 8;
  int indexed = mop == 1 || mop == 3;
  int data_eb = indexed ? 1 << ((h->vtype >> 3) & 7) : eb;
  uint64_t base = h->x[(insn >> 15) & 31];
  uint64_t count = h->vl;
  uint64_t first = ~0ull, last = 0;

  *lo = 0;
  *hi = ~0ull;
  if (mop != 0 && store)
    return;
  if (mop == 0 && field == 8)
    count = (uint64_t)nf * NK_VLENB / (uint64_t)eb;
  else if (h->vtype >> 63)
    return;
  else if (mop == 0 && field == 0xb)
    count = (h->vl + 7) / 8;

  for (uint64_t i = h->vstart; i < count; i++) {
    uint64_t addr = base + i * (uint64_t)data_eb;
    if (mop != 0 && masked && !mask_bit(h, i))
      continue;
    if (indexed) {
      uint64_t index = 0;
      for (int k = eb - 1; k >= 0; k--) {
        uint64_t at = (uint64_t)field * NK_VLENB + i * (uint64_t)eb + (uint64_t)k;
        index = (index << 8) | (at < 32ull * NK_VLENB ? h->vreg[0][at] : 0);
      }
      addr = base + index;
    } else if (mop == 2) {
      addr = base + i * h->x[field];
    }
    if (addr >= NK_PADDR_LIMIT || addr + (uint64_t)data_eb - 1 >= NK_PADDR_LIMIT)
      return;
    if (addr < first)
      first = addr;
    if (addr + (uint64_t)data_eb - 1 > last)
      last = addr + (uint64_t)data_eb - 1;
  }
  if (first > last)
    return;
  *lo = first;
  *hi = last;
}

/* ==========================================================================
 * Delivery
 * ========================================================================== */

static void deliver(uint64_t cycle)
{
  for (int kind = EV_VREQ; kind <= EV_LATE; kind++) {
    for (;;) {
      event_t *best = NULL;
      for (int i = 0; i < EVENTS; i++) {
        event_t *e = &events[i];
        if (e->used && e->kind == kind && e->due <= cycle && (!best || e->seq < best->seq))
          best = e;
      }
      if (!best)
        break;
      nk_commit_t *c = &best->commit;
      if (kind == EV_VREQ) {
        nk_dpi_push_vreq(best->hart, (long long)best->word, 8, best->op == NK_MOP_WRITE);
      } else if (kind == EV_BANK) {
        uint64_t offset = best->word - NK_SMEM_BASE;
        if (!best->rd_we && best->op != NK_MOP_READ && best->op != NK_MOP_LR)
          stores_pending[best->hart]--;
        int local = (int)(offset >> 17) == best->hart;
        int src = !local ? NK_BANK_SRC_REMOTE : best->rd_we ? NK_BANK_SRC_VLSU : NK_BANK_SRC_CORE;
        if (next_random() % 2)
          src = NK_BANK_SRC_REMOTE;
        nk_dpi_push_bank((int)(offset >> 17), (int)((offset >> 3) & 7), src, best->op,
                         (int)((offset >> 6) & 0x7ff), best->hart, 1, (long long)best->before,
                         (int)best->mask, (long long)best->after);
      } else if (kind == EV_RETIRE) {
        int intr = c->trap && (c->cause & NK_CAUSE_INTERRUPT);
        nk_dpi_push_retire(best->hart, (long long)c->pc, (int)c->insn, c->trap, intr,
                           (long long)c->cause, (long long)c->tval, best->rd_we, c->rd,
                           (long long)c->rd_value, best->rd_late);
      } else {
        nk_dpi_push_late(best->hart, c->rd, (long long)c->rd_value);
        late_pending[best->hart] &= ~(1u << c->rd);
      }
      best->used = 0;
    }
  }
  nk_dpi_tick();
  nk_dpi_flush((long long)cycle);
}

static int queue_empty(void)
{
  for (int i = 0; i < EVENTS; i++)
    if (events[i].used)
      return 0;
  return 1;
}

static int same_bank(uint64_t a, uint64_t b)
{
  return ((a - NK_SMEM_BASE) >> 17) == ((b - NK_SMEM_BASE) >> 17) && ((a ^ b) & 0x38) == 0;
}

/* A scalar load that meets no vector range is sent while an older vector
 * store of its hart may still have writes to make, so its access can reach
 * its bank ahead of any of them that follow the store's retirement. The
 * load's access is moved, at random, ahead of one such write, where no other
 * access touches the load's word and no other access of the hart its bank
 * in between. A write of the store to other bytes of the load's word then
 * still finds them old. */
static void pass_store(event_t *load, unsigned load_bytes, uint64_t older_retired)
{
  event_t *candidates[64];
  int count = 0;

  for (int i = 0; i < EVENTS && count < 64; i++) {
    event_t *e = &events[i];
    if (!e->used || e->kind != EV_BANK || e->hart != load->hart || !e->vstore ||
        e->seq > load->seq || e->due <= older_retired)
      continue;
    int retired = 1;
    for (int k = 0; k < EVENTS; k++)
      if (events[k].used && events[k].kind == EV_RETIRE && events[k].inst == e->inst &&
          events[k].due >= e->due)
        retired = 0;
    if (retired)
      candidates[count++] = e;
  }
  if (!count || next_random() % 2)
    return;
  event_t *target = candidates[next_random() % (uint32_t)count];

  /* every access in between, oldest last, to undo the store's bytes */
  event_t *between[EVENTS / 8];
  int passed = 0;
  for (int i = 0; i < EVENTS; i++) {
    event_t *e = &events[i];
    if (!e->used || e == load || e->seq < target->seq || e->seq > load->seq)
      continue;
    if (e->kind != EV_BANK)
      continue;
    if (e->word == load->word) {
      if (e->hart != load->hart || !e->vstore || (e->mask & load_bytes) || passed == EVENTS / 8)
        return;
      between[passed++] = e;
    } else if (e->hart == load->hart && !e->vstore && same_bank(e->word, load->word)) {
      return;
    }
  }
  for (int i = 0; i < passed; i++)
    for (int k = i + 1; k < passed; k++)
      if (between[k]->seq > between[i]->seq) {
        event_t *t = between[i];
        between[i] = between[k];
        between[k] = t;
      }
  for (int i = 0; i < passed; i++) {
    uint64_t bytes = 0;
    for (int b = 0; b < 8; b++)
      if (between[i]->mask & (1u << b))
        bytes |= 0xffull << (8 * b);
    load->before = (load->before & ~bytes) | (between[i]->before & bytes);
  }
  load->after = load->before;

  uint64_t seq = target->seq;
  for (int i = 0; i < EVENTS; i++)
    if (events[i].used && events[i].seq >= seq && events[i].seq < load->seq)
      events[i].seq++;
  load->seq = seq;
  load->due = target->due;
}

/* ==========================================================================
 * Run
 * ========================================================================== */

static void step_hart(nk_model_t *design, int hart, uint64_t cycle)
{
  nk_hart_t *h = &design->hart[hart];
  nk_commit_t c;

  if (nk_hart_take_pending_interrupt(design, hart, &c)) {
    uint64_t due = cycle + next_random() % 3;
    if (due < last_retire_due[hart])
      due = last_retire_due[hart];
    last_retire_due[hart] = due;
    event_t *r = new_event(EV_RETIRE, due);
    r->hart = hart;
    r->commit = c;
    return;
  }
  if (h->wfi)
    return;

  uint32_t insn = (uint32_t)nk_mem_peek(design, h->pc, 4);
  if (registers_used(insn) & late_pending[hart])
    return;
  int vector_memory = ((insn & 0x7f) == 0x07 || (insn & 0x7f) == 0x27) &&
                      (((insn >> 12) & 7) == 0 || ((insn >> 12) & 7) >= 5);
  if (vector_memory && stores_pending[hart])
    return;

  /* A scalar store or atomic is not sent while any vector memory
     instruction of the hart is pending, and that instruction has left WB by
     then, so its retirement and bank accesses all come before the scalar
     access. A scalar load waits for the retirement of every older vector
     memory instruction, and for the rest of those whose kind's range, the
     span from the lowest to the highest byte of every pending access of
     that kind, holds a byte of the load. */
  uint32_t opcode = insn & 0x7f;
  uint64_t load_addr = h->x[(insn >> 15) & 31] + (uint64_t)(int64_t)((int32_t)insn >> 20);
  uint64_t load_last = load_addr + (1u << ((insn >> 12) & 3)) - 1;
  uint64_t store_lo = ~0ull, store_hi = 0, load_lo = ~0ull, load_hi = 0;
  if (opcode == 0x23 || opcode == 0x2f)
    for (int i = 0; i < EVENTS; i++)
      if (events[i].used && events[i].hart == hart && (events[i].vstore || events[i].vmem))
        return;
  if (opcode == 0x03) {
    for (int i = 0; i < EVENTS; i++) {
      event_t *e = &events[i];
      if (!e->used || e->hart != hart || !e->vmem)
        continue;
      if (e->kind == EV_RETIRE)
        return;
      uint64_t *lo = e->vstore ? &store_lo : &load_lo;
      uint64_t *hi = e->vstore ? &store_hi : &load_hi;
      if (e->lo < *lo)
        *lo = e->lo;
      if (e->hi > *hi)
        *hi = e->hi;
    }
    if ((store_lo <= load_last && load_addr <= store_hi) ||
        (load_lo <= load_last && load_addr <= load_hi))
      return;
  }

  /* The core holds every younger memory instruction until an LR, SC or
     AMO has its response. */
  if (opcode == 0x03 || opcode == 0x23 || opcode == 0x2f || vector_memory)
    for (int i = 0; i < EVENTS; i++)
      if (events[i].used && events[i].atomic && events[i].hart == hart)
        return;
  int vector_store = opcode == 0x27 && (((insn >> 12) & 7) == 0 || ((insn >> 12) & 7) >= 5);

  uint64_t range_lo = 0, range_hi = ~0ull;
  if (vector_memory)
    vector_range(h, insn, &range_lo, &range_hi);

  step_bank_count = 0;
  step_vector = (insn & 0x7f) == 0x07 || (insn & 0x7f) == 0x27;
  step_count++;
  nk_hart_step(design, hart, &c);

  /* A unit-stride load also reads the words around its elements that its
     path reads: the rest of its span in the tile's own memory, or whole
     64-byte blocks outside it. */
  if (vector_memory && !vector_store && !c.trap && !(((insn >> 26) & 3) != 0) &&
      range_lo <= range_hi && range_hi != ~0ull) {
    uint64_t own = NK_SMEM_BASE + (uint64_t)hart * NK_TILE_MEM_SIZE;
    int inside = range_lo >= own && range_hi < own + NK_TILE_MEM_SIZE;
    int outside = range_hi < own || range_lo >= own + NK_TILE_MEM_SIZE;
    uint64_t first = inside ? range_lo & ~7ull : range_lo & ~63ull;
    uint64_t last = inside ? range_hi : range_hi | 63ull;
    for (uint64_t word = first; (inside || outside) && word <= last; word += 8) {
      if (!nk_mem_is_smem(word) || step_bank_count == 256)
        continue;
      int seen = 0;
      for (int i = 0; i < step_bank_count && !seen; i++)
        seen = step_banks[i].word == word && step_banks[i].op == NK_MOP_READ;
      if (seen)
        continue;
      event_t *e = &step_banks[step_bank_count++];
      e->hart = hart;
      e->op = NK_MOP_READ;
      e->word = word;
      e->before = nk_mem_peek(design, word, 8);
      e->after = e->before;
      e->mask = 0;
    }
  }

  /* nk_vlsu sees a vector instruction only after every older instruction
     of the hart has left WB, so its requests and accesses come after their
     retirements */
  uint64_t older_retired = last_retire_due[hart];

  /* bank accesses in the global order the design performed them */
  uint64_t bank_due = cycle;
  uint64_t first_bank_due = ~0ull;
  event_t *load_bank = NULL;
  for (int i = 0; i < step_bank_count; i++) {
    uint64_t due = cycle + next_random() % 5;
    if (step_vector && due <= older_retired)
      due = older_retired + 1;
    if (due < last_bank_due)
      due = last_bank_due;
    last_bank_due = due;
    bank_due = due;
    if (first_bank_due == ~0ull)
      first_bank_due = due;
    event_t *b = new_event(EV_BANK, due);
    b->hart = step_banks[i].hart;
    b->op = step_banks[i].op;
    b->word = step_banks[i].word;
    b->before = step_banks[i].before;
    b->after = step_banks[i].after;
    b->mask = step_banks[i].mask;
    if (b->op == NK_MOP_WRITE && b->mask == 0xffu)
      b->before = 0;
    b->rd_we = step_vector;
    b->vstore = vector_store;
    b->vmem = vector_memory;
    b->inst = step_count;
    b->lo = range_lo;
    b->hi = range_hi;
    b->atomic = !step_vector && b->op != NK_MOP_READ && b->op != NK_MOP_WRITE;
    if (!step_vector && b->op != NK_MOP_READ && b->op != NK_MOP_LR)
      stores_pending[b->hart]++;
    if (opcode == 0x03 && b->op == NK_MOP_READ)
      load_bank = b;
  }
  if (load_bank)
    pass_store(load_bank, ((1u << (1u << ((insn >> 12) & 3))) - 1u) << (load_addr & 7),
               older_retired);

  uint64_t retire_due = cycle + next_random() % 3;
  if (retire_due < last_retire_due[hart])
    retire_due = last_retire_due[hart];
  /* the requests below still come before any younger retirement */
  if (step_vector && retire_due <= older_retired)
    retire_due = older_retired + 1;
  last_retire_due[hart] = retire_due;
  event_t *r = new_event(EV_RETIRE, retire_due);
  r->hart = hart;
  r->commit = c;
  r->vstore = vector_store;
  r->vmem = vector_memory;
  r->inst = step_count;
  r->lo = range_lo;
  r->hi = range_hi;

  /* nk_vlsu's requests come before their bank accesses and before any
     younger instruction of the hart retires */
  if (step_vector) {
    uint64_t due = first_bank_due < retire_due ? first_bank_due : retire_due;
    if (due <= older_retired)
      due = older_retired + 1;
    for (int i = 0; i < step_bank_count; i++) {
      event_t *v = new_event(EV_VREQ, due);
      v->hart = step_banks[i].hart;
      v->op = step_banks[i].op;
      v->word = step_banks[i].word;
      v->vstore = vector_store;
      v->vmem = vector_memory;
      v->inst = step_count;
      v->lo = range_lo;
      v->hi = range_hi;
    }
  }

  int late = !c.trap && c.rd_valid && c.rd != 0 && is_late_kind(insn, step_bank_count > 0);
  r->rd_we = !c.trap && c.rd_valid && c.rd != 0 && !late;
  r->rd_late = late;
  if (late) {
    uint64_t due = (retire_due > bank_due ? retire_due : bank_due) + 1 + next_random() % 4;
    event_t *l = new_event(EV_LATE, due);
    l->hart = hart;
    l->commit = c;
    late_pending[hart] |= 1u << c.rd;
  }
}

/* A second model instance stands in for the RTL. Its retirements, bank
 * accesses and late register writes reach the DPI functions with random
 * delays, bank accesses sometimes ahead of their retirement, in the order
 * the testbench monitors would deliver them. */
int nk_cosim_check(const char *elf, uint32_t seed, uint64_t max_cycles)
{
  nk_model_t *design = nk_model_create();
  uint64_t entry;

  rng ^= seed;
  if (nk_elf_load(design, elf, &entry) || nk_dpi_init(elf, 1, 0))
    return 2;
  design->tohost_valid = nk_elf_symbol(elf, "tohost", &design->tohost_addr);
  nk_bus_error_from_elf(design, elf);
  design->bank_hook = bank_hook;
  design->opt.sc_repeat = NK_SC_REPEAT_RANDOM;
  design->random_state = seed;

  /* the design's tile memory starts from unknown values */
  for (uint64_t i = 0; i < NK_SMEM_SIZE; i++)
    design->smem[i] = (uint8_t)next_random();
  nk_m = nk_dpi_model();

  /* the same configuration writes on both sides */
  for (int t = 0; t < NK_HARTS; t++)
    design->boot_addr[t] = entry;
  for (int t = 0; t < NK_HARTS; t++) {
    nk_dpi_cfg_write(0x100 + 8 * t, (int)(uint32_t)entry);
    nk_dpi_cfg_write(0x104 + 8 * t, (int)(entry >> 32));
  }
  int pairs = nk_dpi_config_load(elf);
  int fetch_written = 0;
  for (int i = 0; i < pairs; i++) {
    int offset = nk_dpi_config_offset(i);
    fetch_written |= offset == 0x10;
    nk_cfg_write(design, (uint32_t)offset, (uint32_t)nk_dpi_config_value(i));
    nk_dpi_cfg_write(offset, nk_dpi_config_value(i));
    /* the second model commits at once, as nk_part does with idle tiles */
    nk_dpi_commit_copied();
  }
  if (!fetch_written) {
    nk_cfg_write(design, 0x10, 1);
    nk_dpi_cfg_write(0x10, 1);
  }

  /* reset leaves the register files undefined in the design */
  for (int t = 0; t < NK_HARTS; t++) {
    for (int r = 1; r < 32; r++)
      design->hart[t].x[r] = ((uint64_t)next_random() << 40) ^ next_random();
    for (int r = 0; r < 32; r++)
      for (int b = 0; b < NK_VLENB; b++)
        design->hart[t].vreg[r][b] = (uint8_t)next_random();
  }

  uint64_t cycle = 0;
  while (cycle < max_cycles && !design->tohost_written) {
    for (int t = 0; t < NK_HARTS && !design->tohost_written; t++)
      if (design->hart[t].enabled && next_random() % 4 != 0)
        step_hart(design, t, cycle);
    nk_model_tick(design, 1);
    deliver(cycle);
    cycle++;
  }
  for (int k = 0; k < 64 && !queue_empty(); k++)
    deliver(cycle++);

  /* both memories must agree */
  nk_model_t *reference = nk_dpi_model();
  int differences = 0;
  for (uint64_t a = NK_SMEM_BASE; a < NK_SMEM_BASE + NK_SMEM_SIZE; a += 8) {
    uint8_t written = reference->smem_written[(a - NK_SMEM_BASE) >> 3];
    if (design->smem_written[(a - NK_SMEM_BASE) >> 3] != written)
      differences++;
    for (int i = 0; i < 8; i++)
      if ((written & (1u << i)) && nk_mem_peek(design, a + (uint64_t)i, 1) !=
                                       nk_mem_peek(reference, a + (uint64_t)i, 1))
        differences++;
  }
  uint64_t cursor = 0, page;
  const uint8_t *bytes;
  while (nk_mem_page_next(design, &cursor, &page, &bytes))
    for (uint32_t i = 0; i < NK_PAGE_BYTES; i += 8)
      if (nk_mem_peek(design, page + i, 8) != nk_mem_peek(reference, page + i, 8))
        differences++;

  printf("nk_cosim_check: %s after %llu cycles, %lld mismatches, %d unperformed, %d memory "
         "differences, tohost 0x%llx\n",
         design->tohost_written ? "ended" : "no end", (unsigned long long)cycle,
         nk_dpi_mismatches(), nk_dpi_unperformed(), differences,
         (unsigned long long)design->tohost_value);
  int ok = design->tohost_written && design->tohost_value == 1 && nk_dpi_mismatches() == 0 &&
           nk_dpi_unperformed() == 0 && differences == 0;
  nk_model_destroy(design);
  return ok ? 0 : 1;
}
