/* ==========================================================================
 * nk_bankemu.c : late bank events for the standalone simulator
 * ========================================================================== */
#include <stdlib.h>
#include <string.h>

#include "nk_bankemu.h"

#define EMU_SLOTS 2048

typedef struct {
  int      used;
  int      hart;
  int      op;
  uint64_t word;
  int      offset;
  int      size;
  uint64_t wdata;
  int      rd;
  int      sign;
  int      vector;
  uint64_t due;
  uint64_t seq;
} emu_op_t;

static emu_op_t    slots[EMU_SLOTS];
static nk_model_t *image;
static uint64_t    sequence;
static uint32_t    random_state = 0x2545f491u;

static uint32_t next_random(void)
{
  random_state = random_state * 1664525u + 1013904223u;
  return random_state >> 8;
}

void nk_bankemu_init(uint32_t seed)
{
  image = nk_model_create();
  random_state ^= seed;
}

static int same_bank(uint64_t a, uint64_t b)
{
  return ((a - NK_SMEM_BASE) >> 17) == ((b - NK_SMEM_BASE) >> 17) &&
         ((a >> 3) & 7) == ((b >> 3) & 7);
}

static void add(int hart, int op, uint64_t word, int offset, int size, uint64_t wdata, int rd,
                int sign, int vector, uint64_t now)
{
  for (int i = 0; i < EMU_SLOTS; i++) {
    emu_op_t *e = &slots[i];
    if (e->used)
      continue;
    e->used = 1;
    e->hart = hart;
    e->op = op;
    e->word = word;
    e->offset = offset;
    e->size = size;
    e->wdata = wdata;
    e->rd = rd;
    e->sign = sign;
    e->vector = vector;
    e->due = now + (next_random() % 9);
    e->seq = sequence++;
    return;
  }
  fprintf(stderr, "nk_bankemu: no free slot\n");
  exit(2);
}

/* ==========================================================================
 * Collect and perform
 * ========================================================================== */

void nk_bankemu_collect(nk_model_t *m, uint64_t now)
{
  for (int t = 0; t < NK_HARTS; t++) {
    nk_hart_t *h = &m->hart[t];
    for (int i = 0; i < NK_MOP_QUEUE; i++) {
      nk_mop_t *q = &h->ops[i];
      if (q->used && !q->handed) {
        q->handed = 1;
        add(t, q->op, q->word, q->offset, q->size, q->wdata, q->rd, q->sign, 0, now);
      }
    }
    for (int i = 0; i < NK_VEXP_QUEUE; i++) {
      nk_vexp_t *v = &h->vexp[i];
      if (v->used && !v->handed) {
        v->handed = 1;
        add(t, NK_MOP_WRITE, v->word, 0, 8, nk_mem_peek(m, v->word, 8), 0, 0, 1, now);
      }
    }
  }
}

static int eligible(const emu_op_t *e, uint64_t now)
{
  if (e->due > now)
    return 0;
  for (int i = 0; i < EMU_SLOTS; i++) {
    const emu_op_t *o = &slots[i];
    if (o->used && o != e && o->hart == e->hart && o->seq < e->seq && same_bank(o->word, e->word))
      return 0;
  }
  return 1;
}

/* Performs one access on the emulator's own image and reports it to the
 * model as the bank trace and the late register write would. */
static void perform(nk_model_t *m, emu_op_t *e)
{
  uint64_t addr = e->word + (uint64_t)e->offset;
  uint64_t before = nk_mem_peek(image, e->word, 8);
  int sc_fail = 0;
  uint64_t value = nk_home_perform(image, e->hart, e->op, addr, e->size, e->wdata, &sc_fail);
  uint64_t after = nk_mem_peek(image, e->word, 8);
  unsigned mask = 0;

  if (e->op != NK_MOP_READ && e->op != NK_MOP_LR && !(e->op == NK_MOP_SC && sc_fail))
    mask = ((1u << e->size) - 1u) << e->offset;

  /* the bank trace reports zero as the old value of a whole-word write */
  if (e->op == NK_MOP_WRITE && mask == 0xffu)
    before = 0;
  nk_model_bank_event(m, e->hart, 1, NK_BANK_SRC_REMOTE, e->op, e->word, before, mask, after);
  if (e->rd && e->op != NK_MOP_WRITE) {
    uint64_t result = e->op == NK_MOP_SC ? value : nk_extend(value, e->size, e->sign);
    nk_model_late_write(m, e->hart, e->rd, result);
  }
  e->used = 0;
}

/* Accesses become due a few rounds after the step, and one hart's accesses
 * to one bank stay in issue order. */
void nk_bankemu_perform(nk_model_t *m, uint64_t now)
{
  /* a random eligible access first, then the rest in slot order */
  int start = (int)(next_random() % EMU_SLOTS);
  for (int k = 0; k < EMU_SLOTS; k++) {
    emu_op_t *e = &slots[(start + k) % EMU_SLOTS];
    if (e->used && eligible(e, now))
      perform(m, e);
  }
}

/* ==========================================================================
 * Stall rules of the core, applied before a step
 * ========================================================================== */

static int pending_for(int hart, int kind)
{
  for (int i = 0; i < EMU_SLOTS; i++) {
    const emu_op_t *e = &slots[i];
    if (!e->used || e->hart != hart)
      continue;
    if (kind == 0)
      return 1;
    if (kind == 1 && e->op >= NK_MOP_LR && e->op != NK_MOP_WRITE)
      return 1;
    if (kind == 2 && e->op == NK_MOP_WRITE && !e->vector)
      return 1;
    if (kind == 3 && e->vector)
      return 1;
  }
  return 0;
}

/* Lowest and highest byte that the elements of a vector load may read, with
 * the mask ignored. Returns 0 when it reads none. */
static int vector_load_span(const nk_hart_t *h, uint32_t insn, uint64_t *lo, uint64_t *hi)
{
  int width = (insn >> 12) & 7;
  int mop = (insn >> 26) & 3;
  int field = (insn >> 20) & 31;
  int nf = (int)(insn >> 29) + 1;
  int eb = width == 0 ? 1 : width == 5 ? 2 : width == 6 ? 4 : 8;
  int indexed = mop == 1 || mop == 3;
  int data_eb = indexed ? 1 << ((h->vtype >> 3) & 7) : eb;
  const uint8_t *vregs = &h->vreg[0][0];
  uint64_t base = h->x[(insn >> 15) & 31];
  uint64_t count = h->vl;

  if (mop == 0 && field == 8)
    count = (uint64_t)nf * NK_VLENB / (uint64_t)eb;
  else if (h->vtype >> 63)
    return 0;
  else if (mop == 0 && field == 0xb)
    count = (h->vl + 7) / 8;

  *lo = ~0ull;
  *hi = 0;
  for (uint64_t i = h->vstart; i < count; i++) {
    uint64_t addr = base + i * (uint64_t)data_eb;
    if (indexed) {
      uint64_t index = 0;
      for (int k = eb - 1; k >= 0; k--) {
        uint64_t at = (uint64_t)field * NK_VLENB + i * (uint64_t)eb + (uint64_t)k;
        index = (index << 8) | (at < 32ull * NK_VLENB ? vregs[at] : 0);
      }
      addr = base + index;
    } else if (mop == 2) {
      addr = base + (uint64_t)((int64_t)i * (int64_t)h->x[field]);
    }
    if (addr < *lo)
      *lo = addr;
    if (addr + (uint64_t)data_eb - 1 > *hi)
      *hi = addr + (uint64_t)data_eb - 1;
  }
  return *lo <= *hi;
}

/* A vector load waits for the hart's older scalar loads of any byte it may
 * read, so that it never returns an older value than they do. */
static int older_load_meets(int hart, const nk_hart_t *h, uint32_t insn)
{
  uint64_t lo, hi;

  if (!vector_load_span(h, insn, &lo, &hi))
    return 0;
  for (int i = 0; i < EMU_SLOTS; i++) {
    const emu_op_t *e = &slots[i];
    if (!e->used || e->hart != hart || e->vector || (e->op != NK_MOP_READ && e->op != NK_MOP_LR))
      continue;
    uint64_t first = e->word + (uint64_t)e->offset;
    if (first <= hi && lo <= first + (uint64_t)e->size - 1)
      return 1;
  }
  return 0;
}

int nk_bankemu_must_wait(nk_model_t *m, int hart)
{
  nk_hart_t *h = &m->hart[hart];
  uint32_t insn = (uint32_t)nk_mem_peek(m, h->pc, 4);
  uint32_t opcode = insn & 0x7f;
  uint32_t used = (1u << ((insn >> 7) & 31)) | (1u << ((insn >> 15) & 31)) |
                  (1u << ((insn >> 20) & 31));
  int memory = opcode == 0x03 || opcode == 0x23 || opcode == 0x2f || opcode == 0x07 ||
               opcode == 0x27;
  int vector_memory = (opcode == 0x07 || opcode == 0x27) && ((insn >> 12) & 7) != 1 &&
                      ((insn >> 12) & 7) != 2 && ((insn >> 12) & 7) != 3 &&
                      ((insn >> 12) & 7) != 4;

  if (h->pending_rd & used & ~1u)
    return 1;
  if ((opcode == 0x0f || opcode == 0x2f) && pending_for(hart, 0))
    return 1;
  if (memory && pending_for(hart, 1))
    return 1;
  if (vector_memory && pending_for(hart, 2))
    return 1;
  if ((opcode == 0x03 || opcode == 0x23) && pending_for(hart, 3))
    return 1;
  if (opcode == 0x07 && vector_memory && older_load_meets(hart, h, insn))
    return 1;
  return 0;
}

int nk_bankemu_idle(void)
{
  for (int i = 0; i < EMU_SLOTS; i++)
    if (slots[i].used)
      return 0;
  return 1;
}

/* Words the model wrote in tile memory that the emulator's image disagrees on. */
int nk_bankemu_compare(nk_model_t *m)
{
  int differences = 0;

  for (uint64_t a = NK_SMEM_BASE; a < NK_SMEM_BASE + NK_SMEM_SIZE; a += 8) {
    if (!m->smem_written[(a - NK_SMEM_BASE) >> 3] && !image->smem_written[(a - NK_SMEM_BASE) >> 3])
      continue;
    if (nk_mem_peek(m, a, 8) != nk_mem_peek(image, a, 8)) {
      if (differences < 8)
        fprintf(stderr, "nk_bankemu: 0x%010llx model 0x%016llx, banks 0x%016llx\n",
                (unsigned long long)a, (unsigned long long)nk_mem_peek(m, a, 8),
                (unsigned long long)nk_mem_peek(image, a, 8));
      differences++;
    }
  }
  return differences;
}
