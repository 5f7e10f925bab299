/* ==========================================================================
 * nk_order.c : tile memory accesses in the order the home banks perform them
 * ========================================================================== */
#include <stdarg.h>
#include <string.h>

#include "nk_model.h"

void nk_model_report(nk_model_t *m, const char *fmt, ...)
{
  va_list args;

  m->mismatches++;
  if (!m->log)
    return;
  va_start(args, fmt);
  vfprintf(m->log, fmt, args);
  va_end(args);
  fputc('\n', m->log);
}

/* ==========================================================================
 * Word helpers
 * ========================================================================== */

static uint64_t size_mask(int size) { return size == 8 ? ~0ull : ((1ull << (8 * size)) - 1); }

static uint64_t extract(uint64_t word, int offset, int size)
{
  return (word >> (8 * offset)) & size_mask(size);
}

static uint64_t merge(uint64_t word, int offset, int size, uint64_t value)
{
  uint64_t field = size_mask(size) << (8 * offset);
  return (word & ~field) | ((value << (8 * offset)) & field);
}

/* Writes only the given bytes, so the record of written bytes stays exact. */
static void poke_bytes(nk_model_t *m, uint64_t word, uint64_t value, unsigned mask)
{
  for (int i = 0; i < 8; i++) {
    if (mask & (1u << i)) {
      uint8_t byte = (uint8_t)(value >> (8 * i));
      nk_mem_write_bytes(m, word + (uint64_t)i, &byte, 1);
    }
  }
}

/* A load or LR reads only the bytes from its address to its address plus
 * its size less one. The rest of its word may still wait for a younger
 * vector store of the hart that the load passed, which the model has applied
 * at retirement, so the bank check of a read compares only its own bytes. */
static int reads_only(int op) { return op == NK_MOP_READ || op == NK_MOP_LR; }

static void clear_word_reservations(nk_model_t *m, uint64_t word)
{
  nk_resv_clear_word(m, word);
}

static nk_mop_t *oldest(nk_mop_t *queue, int op, uint64_t word)
{
  nk_mop_t *best = NULL;

  for (int i = 0; i < NK_MOP_QUEUE; i++) {
    nk_mop_t *q = &queue[i];
    if (q->used && q->op == op && q->word == word && (!best || q->seq < best->seq))
      best = q;
  }
  return best;
}

static nk_mop_t *free_slot(nk_model_t *m, nk_mop_t *queue, int hart)
{
  for (int i = 0; i < NK_MOP_QUEUE; i++)
    if (!queue[i].used)
      return &queue[i];
  nk_model_report(m, "hart %d: more than %d tile memory accesses in flight", hart, NK_MOP_QUEUE);
  return NULL;
}

/* ==========================================================================
 * Step side
 * ========================================================================== */

/* Returns 1 when the value is known now, 0 when it waits for the bank. */
int nk_order_access(nk_model_t *m, int hart, int op, uint64_t addr, int size,
                    uint64_t wdata, int rd, int sign, uint64_t *value)
{
  nk_hart_t *h = &m->hart[hart];
  uint64_t word = addr & ~7ull;
  int offset = (int)(addr & 7);
  nk_mop_t *e = oldest(h->early, op, word);

  if (e) {
    uint64_t v = extract(e->before, offset, size);
    int success = e->mask != 0;

    switch (op) {
    case NK_MOP_READ:
    case NK_MOP_LR:
      if (v != extract(e->model_word, offset, size))
        nk_model_report(m, "bank word 0x%010llx held 0x%016llx before hart %d op %d, model "
                           "0x%016llx",
                        (unsigned long long)word, (unsigned long long)e->before, hart, op,
                        (unsigned long long)e->model_word);
      break;
    case NK_MOP_SC:
      if (success && extract(e->after, offset, size) != (wdata & size_mask(size)))
        nk_model_report(m, "hart %d: SC at 0x%010llx stored 0x%llx, model 0x%llx", hart,
                        (unsigned long long)addr,
                        (unsigned long long)extract(e->after, offset, size),
                        (unsigned long long)wdata);
      v = success ? 0 : 1;
      break;
    case NK_MOP_WRITE:
      if (extract(e->after, offset, size) != (wdata & size_mask(size)))
        nk_model_report(m, "hart %d: store at 0x%010llx wrote 0x%llx, model 0x%llx", hart,
                        (unsigned long long)addr,
                        (unsigned long long)extract(e->after, offset, size),
                        (unsigned long long)(wdata & size_mask(size)));
      break;
    default: {
      uint64_t expect = nk_amo_compute(op, size, v, wdata) & size_mask(size);
      if (extract(e->after, offset, size) != expect)
        nk_model_report(m, "hart %d: AMO at 0x%010llx wrote 0x%llx, model 0x%llx", hart,
                        (unsigned long long)addr,
                        (unsigned long long)extract(e->after, offset, size),
                        (unsigned long long)expect);
      break;
    }
    }
    *value = op == NK_MOP_SC ? v : nk_extend(v, size, sign);
    e->used = 0;
    return 1;
  }

  nk_mop_t *q = free_slot(m, h->ops, hart);
  if (!q)
    return 0;
  memset(q, 0, sizeof *q);
  q->used = 1;
  q->op = op;
  q->word = word;
  q->offset = offset;
  q->size = size;
  q->wdata = wdata;
  q->rd = rd;
  q->sign = sign;
  q->seq = h->seq++;
  if (rd && op != NK_MOP_WRITE)
    h->pending_rd |= 1u << rd;
  return 0;
}

/* A bank access of an SC of the hart to the word that came before the step
 * of the SC now stepped. One that follows a bank access of an LR not yet
 * stepped belongs to a later SC, since an SC waits for the LR before it. */
static nk_mop_t *early_sc(nk_model_t *m, int hart, uint64_t addr)
{
  nk_hart_t *h = &m->hart[hart];
  nk_mop_t *e = oldest(h->early, NK_MOP_SC, addr & ~7ull);

  if (!e)
    return NULL;
  for (int i = 0; i < NK_MOP_QUEUE; i++)
    if (h->early[i].used && h->early[i].op == NK_MOP_LR && h->early[i].seq < e->seq)
      return NULL;
  return e;
}

int nk_order_early_sc(nk_model_t *m, int hart, uint64_t addr)
{
  return early_sc(m, hart, addr) != NULL;
}

/* The step of an SC that the core must fail itself: no bank access of it
 * may have come before. */
void nk_order_local_sc(nk_model_t *m, int hart, uint64_t addr)
{
  nk_mop_t *e = early_sc(m, hart, addr);

  if (!e)
    return;
  nk_model_report(m, "hart %d: SC at 0x%010llx reached its bank, model expected the core to fail it",
                  hart, (unsigned long long)addr);
  e->used = 0;
}

void nk_vec_expect_word(nk_model_t *m, int hart, uint64_t word, int write)
{
  nk_hart_t *h = &m->hart[hart];
  nk_vexp_t *slot = NULL;

  /* elements of one instruction in one word make one bank access */
  for (int i = 0; i < NK_VEXP_QUEUE; i++) {
    nk_vexp_t *v = &h->vexp[i];
    if (v->used && v->matched && v->inst != h->vinst)
      v->used = 0;
    if (v->used && v->word == word && v->write == write && v->inst == h->vinst)
      return;
    if (!v->used && !slot)
      slot = v;
  }
  if (!slot) {
    nk_model_report(m, "hart %d: more than %d vector words in flight", hart, NK_VEXP_QUEUE);
    return;
  }
  nk_mop_t *e = oldest(h->early, write ? NK_MOP_WRITE : NK_MOP_READ, word);
  slot->used = 1;
  slot->word = word;
  slot->write = write;
  slot->inst = h->vinst;
  slot->seq = h->seq;
  slot->matched = e != NULL;
  slot->handed = e != NULL;
  if (e)
    e->used = 0;
}

/* Performs q as op on the word old, whose bytes at q read v. Returns the word
 * that q leaves, sets *wrote when it writes, and *result to the value its rd
 * takes. An SC takes the hart's reservation. */
static uint64_t perform(nk_model_t *m, int hart, const nk_mop_t *q, int op, uint64_t old,
                        uint64_t v, int *wrote, uint64_t *result)
{
  *wrote = op != NK_MOP_READ && op != NK_MOP_LR;
  *result = nk_extend(v, q->size, q->sign);
  switch (op) {
  case NK_MOP_READ:
  case NK_MOP_LR:
    return old;
  case NK_MOP_WRITE:
    return merge(old, q->offset, q->size, q->wdata);
  case NK_MOP_SC:
    *wrote = nk_resv_take(m, hart, q->word);
    *result = *wrote ? 0 : 1;
    return *wrote ? merge(old, q->offset, q->size, q->wdata) : old;
  default:
    return merge(old, q->offset, q->size, nk_amo_compute(op, q->size, v, q->wdata));
  }
}

/* A vector memory instruction starts only after every older store, SC and
 * AMO of its hart is acknowledged, though it may retire before. Those still
 * waiting for their bank are therefore applied now, in issue order, and
 * their bank events are later checked against what was applied. */
void nk_order_apply_stores(nk_model_t *m, int hart)
{
  nk_hart_t *h = &m->hart[hart];

  for (;;) {
    nk_mop_t *next = NULL;
    for (int i = 0; i < NK_MOP_QUEUE; i++) {
      nk_mop_t *q = &h->ops[i];
      if (q->used && q->op != NK_MOP_READ && q->op != NK_MOP_LR && !q->applied &&
          (!next || q->seq < next->seq))
        next = q;
    }
    if (!next)
      return;
    uint64_t old = nk_mem_peek(m, next->word, 8);
    uint64_t result;
    int wrote;

    next->known = m->smem_written[(next->word - NK_SMEM_BASE) >> 3];
    next->before = old;
    next->after = perform(m, hart, next, next->op, old, extract(old, next->offset, next->size),
                          &wrote, &result);
    next->mask = (uint8_t)(wrote ? ((1u << next->size) - 1u) << next->offset : 0);
    next->applied = 1;
    if (wrote) {
      clear_word_reservations(m, next->word);
      poke_bytes(m, next->word, next->after, next->mask);
    }
    if (next->rd && next->op != NK_MOP_WRITE) {
      h->x[next->rd] = result;
      h->pending_rd &= ~(1u << next->rd);
    }
  }
}

/* A request of nk_vlsu seen at its port: the banks will report one access
 * per word, which belongs to the vector instruction. */
void nk_model_vector_request(nk_model_t *m, int hart, uint64_t addr, uint64_t bytes, int write)
{
  nk_hart_t *h = &m->hart[hart];

  if (!nk_mem_is_smem(addr))
    return;
  for (uint64_t word = addr & ~7ull; word < addr + bytes; word += 8) {
    nk_vexp_t *slot = NULL;
    for (int i = 0; i < NK_VEXP_QUEUE && !slot; i++)
      if (!h->vexp[i].used)
        slot = &h->vexp[i];
    if (!slot) {
      nk_model_report(m, "hart %d: more than %d vector words in flight", hart, NK_VEXP_QUEUE);
      return;
    }
    slot->used = 1;
    slot->word = word;
    slot->write = write;
    slot->inst = h->seq++;
    slot->seq = slot->inst;
    slot->matched = 0;
    slot->handed = 1;
    slot->epoch = h->vm_retired;
    slot->discard = 0;
  }
}

/* ==========================================================================
 * Vector writes that reach a bank before the model steps their store
 * ========================================================================== */

static void vnew_release_word(nk_model_t *m, uint64_t word)
{
  for (int i = 0; i < NK_VOLD; i++)
    if (m->vnew[i].used && m->vnew[i].word == word)
      m->vnew[i].used = 0;
}

/* A bank write of a vector store whose old copy the model has not taken
   yet, because it has not stepped the store. Further writes of the word
   before the step (element requests of one store) join its entry. */
static void vnew_note(nk_model_t *m, int hart, uint64_t word, uint64_t after, unsigned mask,
                      uint64_t epoch)
{
  /* A store's requests follow the retirement of the vector memory
     instruction before it, so a write requested when every store it can
     belong to is stepped is a late element write of a stepped store. */
  if (m->opt.vreq_observed && epoch + 1 <= m->hart[hart].vinst)
    return;
  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vold[i];
    if (o->used && o->hart == hart && o->word == word &&
        (!o->written || (o->multiple && o->inst == m->hart[hart].vinst)))
      return;
  }
  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vnew[i];
    if (o->used && o->hart == hart && o->word == word && o->inst == ~0ull) {
      o->value = after;
      o->mask |= (uint8_t)mask;
      return;
    }
  }
  nk_vold_t *o = &m->vnew[m->vnew_next];
  m->vnew_next = (m->vnew_next + 1) % NK_VOLD;
  o->used = 1;
  o->hart = hart;
  o->inst = ~0ull;
  o->word = word;
  o->value = after;
  o->mask = (uint8_t)mask;
}

/* The store now stepped already wrote the word at its bank, so no old copy
   is kept for it; further elements of the store in the word find it too. */
static int vnew_stepped(nk_model_t *m, int hart, uint64_t word, uint64_t inst)
{
  int found = 0;

  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vnew[i];
    if (o->used && o->hart == hart && o->word == word && (o->inst == ~0ull || o->inst == inst)) {
      o->inst = inst;
      found = 1;
    }
  }
  return found;
}

/* Keeps the word as it was before the current vector store of the hart
 * writes it, once per instruction, so that another hart's scalar read that
 * reaches the bank before the store can be matched with it. */
static void store_old_word(nk_model_t *m, int hart, uint64_t addr, unsigned mask);

void nk_vec_store_old(nk_model_t *m, int hart, uint64_t addr, int size)
{
  uint64_t last = addr + (uint64_t)size - 1;

  for (uint64_t word = addr & ~7ull; word <= last; word += 8) {
    unsigned mask = 0;
    for (uint64_t a = word; a < word + 8; a++)
      if (a >= addr && a <= last)
        mask |= 1u << (a & 7);
    store_old_word(m, hart, word, mask);
  }
}

static void store_old_word(nk_model_t *m, int hart, uint64_t addr, unsigned mask)
{
  /* An older load of the hart that its bank has not performed yet still
     reads the word as it was before this store. */
  nk_hart_t *h = &m->hart[hart];
  for (int i = 0; i < NK_MOP_QUEUE; i++) {
    nk_mop_t *q = &h->ops[i];
    if (q->used && !q->passed && q->word == (addr & ~7ull) &&
        (q->op == NK_MOP_READ || q->op == NK_MOP_LR)) {
      q->passed = 1;
      q->passed_word = nk_mem_peek(m, q->word, 8);
    }
  }

  uint64_t word = addr & ~7ull;
  uint64_t inst = m->hart[hart].vinst;

  if (vnew_stepped(m, hart, word, inst))
    return;
  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vold[i];
    if (o->used && o->hart == hart && o->word == word && o->inst == inst) {
      o->mask |= (uint8_t)mask;
      return;
    }
  }
  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vold[i];
    if (o->used && o->written && o->hart == hart && o->word == word)
      o->used = 0;
  }
  /* an entry whose write is still to come is never given up */
  nk_vold_t *o = NULL;
  for (int k = 0; k < NK_VOLD && !o; k++) {
    nk_vold_t *c = &m->vold[(m->vold_next + k) % NK_VOLD];
    if (!c->used || (c->written && c->inst != m->hart[c->hart].vinst))
      o = c;
  }
  if (!o) {
    nk_model_report(m, "hart %d: more than %d vector store words wait for their bank", hart,
                    NK_VOLD);
    o = &m->vold[m->vold_next];
  }
  m->vold_next = (int)(o - m->vold + 1) % NK_VOLD;
  o->used = 1;
  o->written = 0;
  o->hart = hart;
  o->inst = inst;
  o->word = word;
  o->value = nk_mem_peek(m, word, 8);
  o->mask = (uint8_t)mask;
  o->stamp = m->vold_stamp++;
  o->multiple = !m->opt.vreq_observed ||
                (((uint32_t)nk_mem_peek(m, m->hart[hart].pc, 4) >> 26) & 3) != 0;
}

/* The oldest store of the hart to the word that the bank has not written
   yet is the one written now. Its entry stays, marked written, so that a
   later bank write of the same store to the word is known to follow the
   model's step. On the cluster a unit-stride store writes each word once,
   so there a later write of the word belongs to a younger store. */
static void vold_release(nk_model_t *m, int hart, uint64_t word)
{
  nk_vold_t *oldest_store = NULL;

  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vold[i];
    if (o->used && !o->written && o->hart == hart && o->word == word &&
        (!oldest_store || o->stamp < oldest_store->stamp))
      oldest_store = o;
  }
  if (oldest_store)
    oldest_store->written = 1;
}

/* A read that found the word as it was before another hart's vector store
 * that the model applied at retirement but the bank has not yet seen, or
 * as another hart's write left it that the bank performed before the model
 * stepped it. Each byte must match the model or one of those values. */
static int byte_of(uint64_t word, int b) { return (int)((word >> (8 * b)) & 0xff); }

static int vold_explains(nk_model_t *m, int hart, uint64_t word, uint64_t model_old,
                         uint64_t before, uint64_t compared)
{
  uint64_t candidates[2 * NK_VOLD + NK_HARTS * NK_MOP_QUEUE];
  int count = 0;

  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vold[i];
    if (o->used && !o->written && o->hart != hart && o->word == word)
      candidates[count++] = o->value;
  }
  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vnew[i];
    if (o->used && o->hart != hart && o->word == word)
      candidates[count++] = o->value;
  }
  for (int other = 0; other < NK_HARTS; other++) {
    if (other == hart)
      continue;
    for (int i = 0; i < NK_MOP_QUEUE; i++) {
      nk_mop_t *e = &m->hart[other].early[i];
      if (e->used && e->op == NK_MOP_WRITE && e->word == word)
        candidates[count++] = e->after;
    }
  }
  if (count == 0)
    return 0;
  for (int b = 0; b < 8; b++) {
    if (!byte_of(compared, b))
      continue;
    int explained = byte_of(before, b) == byte_of(model_old, b);
    for (int i = 0; i < count && !explained; i++)
      explained = byte_of(before, b) == byte_of(candidates[i], b);
    if (!explained)
      return 0;
  }
  return 1;
}

/* ==========================================================================
 * Vector reads behind older scalar accesses of the hart
 * ========================================================================== */

static const char *op_name(int op)
{
  switch (op) {
  case NK_MOP_READ:  return "load";
  case NK_MOP_WRITE: return "store";
  case NK_MOP_LR:    return "LR";
  case NK_MOP_SC:    return "SC";
  default:           return "AMO";
  }
}

/* Bytes of one data element of the vector memory instruction insn. */
static int element_size(const nk_hart_t *h, uint32_t insn)
{
  int width = (insn >> 12) & 7;
  int mop = (insn >> 26) & 3;

  if (mop == 1 || mop == 3)
    return 1 << ((h->vtype >> 3) & 7);
  return width == 0 ? 1 : width == 5 ? 2 : width == 6 ? 4 : 8;
}

/* Notes the bytes of one active element of the vector load being stepped. */
static void vread_note(nk_model_t *m, nk_hart_t *h, uint64_t addr)
{
  uint32_t insn = (uint32_t)nk_mem_peek(m, h->pc, 4);
  int size = element_size(h, insn);

  for (uint64_t a = addr; a < addr + (uint64_t)size; a++) {
    uint64_t word = a & ~7ull;
    int last = (h->vread_next - 1 + NK_VREAD) % NK_VREAD;
    if (h->vread_count && h->vread_inst[last] == h->vinst && h->vread_word[last] == word) {
      h->vread_bytes[last] |= (uint8_t)(1u << (a & 7));
      continue;
    }
    h->vread_word[h->vread_next] = word;
    h->vread_inst[h->vread_next] = h->vinst;
    h->vread_seq[h->vread_next] = h->seq;
    h->vread_bytes[h->vread_next] = (uint8_t)(1u << (a & 7));
    h->vread_next = (h->vread_next + 1) % NK_VREAD;
    if (h->vread_count < NK_VREAD)
      h->vread_count++;
  }
}

/* One vector load that may have sent a read of a word: the bytes its active
 * elements read there, and the lowest and highest byte of all of them. */
typedef struct {
  int      older;
  uint8_t  bytes;
  uint64_t lo;
  uint64_t hi;
} vreader_t;

/* The hart's next instruction, when it is a vector load that has not
 * retired yet, from the hart's state before its step. */
static int next_vector_load(nk_model_t *m, const nk_hart_t *h, uint64_t word, vreader_t *r)
{
  uint32_t insn = (uint32_t)nk_mem_peek(m, h->pc, 4);
  int width = (insn >> 12) & 7;
  int mop = (insn >> 26) & 3;
  int field = (insn >> 20) & 31;
  int masked = !((insn >> 25) & 1);
  int nf = (int)(insn >> 29) + 1;
  int eb = width == 0 ? 1 : width == 5 ? 2 : width == 6 ? 4 : 8;
  int indexed = mop == 1 || mop == 3;
  int size = element_size(h, insn);
  uint64_t base = h->x[(insn >> 15) & 31];
  uint64_t count = h->vl;

  if ((insn & 0x7f) != 0x07 || (width != 0 && width < 5))
    return 0;
  if (mop == 0 && field == 8)
    count = (uint64_t)nf * NK_VLENB / (uint64_t)eb;
  else if (h->vtype >> 63)
    return 0;
  else if (mop == 0 && field == 0xb)
    count = (h->vl + 7) / 8;

  r->older = 0;
  r->bytes = 0;
  r->lo = ~0ull;
  r->hi = 0;
  for (uint64_t i = h->vstart; i < count; i++) {
    if (masked && !((h->vreg[0][(i / 8) % NK_VLENB] >> (i % 8)) & 1))
      continue;
    uint64_t addr = base + i * (uint64_t)size;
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
    for (uint64_t a = addr; a < addr + (uint64_t)size; a++)
      if ((a & ~7ull) == word)
        r->bytes |= (uint8_t)(1u << (a & 7));
    if (addr < r->lo)
      r->lo = addr;
    if (addr + (uint64_t)size - 1 > r->hi)
      r->hi = addr + (uint64_t)size - 1;
  }
  return r->lo <= r->hi;
}

/* The stepped vector loads of the hart that are still noted, at most max. */
static int stepped_vector_loads(const nk_hart_t *h, uint64_t word, uint64_t scalar_seq,
                                vreader_t *list, int max)
{
  uint64_t inst[64];
  int count = 0;

  for (int k = 1; k <= h->vread_count; k++) {
    int i = (h->vread_next - k + NK_VREAD) % NK_VREAD;
    int n = 0;
    while (n < count && inst[n] != h->vread_inst[i])
      n++;
    if (n == count) {
      if (count == max || count == 64)
        continue;
      inst[count] = h->vread_inst[i];
      list[count].older = h->vread_seq[i] <= scalar_seq;
      list[count].bytes = 0;
      list[count].lo = ~0ull;
      list[count].hi = 0;
      count++;
    }
    uint8_t bytes = h->vread_bytes[i];
    if (h->vread_word[i] == word)
      list[n].bytes |= bytes;
    for (int b = 0; b < 8; b++) {
      if (!(bytes & (1u << b)))
        continue;
      uint64_t a = h->vread_word[i] + (uint64_t)b;
      if (a < list[n].lo)
        list[n].lo = a;
      if (a > list[n].hi)
        list[n].hi = a;
    }
  }
  return count;
}

/* A vector read of a word, requested after an older scalar load, LR, SC or
 * AMO of the hart to that word retired and performed before it. The read is
 * reported when every vector load that may have sent it had to wait: a
 * younger load whose active elements read a byte that the scalar load reads,
 * or any byte of the atomic's word. An older load may have sent it only
 * where the scalar load's bytes lie outside its range, since the scalar load
 * waits for it otherwise, and no vector load is pending when an atomic
 * leaves WB. A load whose 64-byte blocks miss the word cannot have sent it,
 * and when no noted load can, nothing is reported. */
static void check_vector_read_order(nk_model_t *m, int hart, uint64_t word, uint64_t request_seq)
{
  nk_hart_t *h = &m->hart[hart];
  vreader_t readers[65];

  for (int i = 0; i < NK_MOP_QUEUE; i++) {
    nk_mop_t *q = &h->ops[i];
    if (!q->used || q->word != word || q->op == NK_MOP_WRITE || q->seq >= request_seq)
      continue;
    unsigned bytes = q->op == NK_MOP_READ ? ((1u << q->size) - 1u) << q->offset : 0xffu;
    uint64_t first = word + (uint64_t)q->offset;
    uint64_t last = first + (uint64_t)q->size - 1;
    int count = stepped_vector_loads(h, word, q->seq, readers, 64);
    if (next_vector_load(m, h, word, &readers[count]))
      count++;

    int possible = 0;
    int allowed = 0;
    for (int k = 0; k < count; k++) {
      vreader_t *r = &readers[k];
      if ((r->lo & ~63ull) > word || (r->hi | 63ull) < word)
        continue;
      if (r->older && (q->op != NK_MOP_READ || (r->lo <= last && first <= r->hi)))
        continue;
      possible = 1;
      if (r->older || !(r->bytes & bytes))
        allowed = 1;
    }
    if (possible && !allowed)
      nk_model_report(m, "hart %d: vector load read word 0x%010llx before the older %s of bytes "
                         "0x%02x",
                      hart, (unsigned long long)word, op_name(q->op), bytes);
  }
}

/* Notes the bytes that an element of the vector load being stepped reads. */
void nk_vec_note_read(nk_model_t *m, int hart, uint64_t addr)
{
  vread_note(m, &m->hart[hart], addr);
}

void nk_vec_expect_range(nk_model_t *m, int hart, uint64_t first, uint64_t last)
{
  nk_hart_t *h = &m->hart[hart];

  for (int i = 0; i < NK_MOP_QUEUE; i++) {
    nk_mop_t *e = &h->early[i];
    if (e->used && e->op == NK_MOP_READ && e->word >= first && e->word <= last)
      e->used = 0;
  }
  if (h->vranges == NK_VRANGES) {
    memmove(&h->vrange_lo[0], &h->vrange_lo[1], sizeof(uint64_t) * (NK_VRANGES - 1));
    memmove(&h->vrange_hi[0], &h->vrange_hi[1], sizeof(uint64_t) * (NK_VRANGES - 1));
    h->vranges--;
  }
  h->vrange_lo[h->vranges] = first;
  h->vrange_hi[h->vranges] = last;
  h->vranges++;
}

/* A scalar access performed at its bank shows which vector loads are done:
 * a store or atomic waits for every older vector load, and a load for those
 * that overlap it. */
static void retire_vector_ranges(nk_hart_t *h, int op, uint64_t word)
{
  int kept = 0;

  for (int i = 0; i < h->vranges; i++) {
    int done = op != NK_MOP_READ || (word >= h->vrange_lo[i] && word <= h->vrange_hi[i]);
    if (!done) {
      h->vrange_lo[kept] = h->vrange_lo[i];
      h->vrange_hi[kept] = h->vrange_hi[i];
      kept++;
    }
  }
  h->vranges = kept;
}

static int in_vector_range(nk_hart_t *h, uint64_t word)
{
  for (int i = 0; i < h->vranges; i++)
    if (word >= h->vrange_lo[i] && word <= h->vrange_hi[i])
      return 1;
  return 0;
}

/* ==========================================================================
 * Vector loads decided at their bank reads
 * ========================================================================== */

/* The word as the bank holds it at this point of the bank order: the
 * model's word, less the bytes of another hart's vector store that the
 * model applied at its step but the bank has not written yet, and with the
 * bytes of a vector store, of any hart, that the bank wrote before the
 * model stepped it. */
static uint64_t bank_view(nk_model_t *m, int hart, uint64_t word, uint64_t model_old,
                          uint8_t *own_new)
{
  uint64_t value = model_old;
  uint8_t claimed = 0;

  *own_new = 0;

  for (;;) {
    nk_vold_t *oldest_store = NULL;
    for (int i = 0; i < NK_VOLD; i++) {
      nk_vold_t *o = &m->vold[i];
      if (o->used && !o->written && o->hart != hart && o->word == word && (o->mask & ~claimed) &&
          (!oldest_store || o->stamp < oldest_store->stamp))
        oldest_store = o;
    }
    if (!oldest_store)
      break;
    for (int b = 0; b < 8; b++) {
      if ((oldest_store->mask & ~claimed) & (1u << b)) {
        uint64_t field = 0xffull << (8 * b);
        value = (value & ~field) | (oldest_store->value & field);
      }
    }
    claimed |= oldest_store->mask;
  }
  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vnew[i];
    if (!o->used || o->word != word || o->inst != ~0ull)
      continue;
    for (int b = 0; b < 8; b++) {
      if (o->mask & (1u << b)) {
        uint64_t field = 0xffull << (8 * b);
        value = (value & ~field) | (o->value & field);
      }
    }
    if (o->hart == hart)
      *own_new |= o->mask;
  }
  return value;
}

/* A read that found bytes of its own hart's vector store before the model
 * stepped the store is in order only if that store is older than the load,
 * and so stepped by the time the load is. */
static int own_store_pending(nk_model_t *m, int hart, uint64_t word, uint8_t bytes)
{
  for (int i = 0; i < NK_VOLD; i++) {
    nk_vold_t *o = &m->vnew[i];
    if (o->used && o->hart == hart && o->word == word && o->inst == ~0ull && (o->mask & bytes))
      return 1;
  }
  return 0;
}

static void vload_record(nk_model_t *m, int hart, uint64_t word, uint64_t model_old,
                         uint64_t before, uint64_t epoch)
{
  nk_hart_t *h = &m->hart[hart];
  nk_vload_read_t *slot = NULL;

  for (int i = 0; i < NK_VLOAD_READS && !slot; i++)
    if (!h->vload_read[i].used)
      slot = &h->vload_read[i];
  if (!slot) {
    nk_model_report(m, "hart %d: more than %d vector reads wait for their load", hart,
                    NK_VLOAD_READS);
    return;
  }
  slot->used = 1;
  slot->word = word;
  slot->value = bank_view(m, hart, word, model_old, &slot->own_new);
  slot->before = before;
  slot->epoch = epoch;
  slot->order = h->vload_order++;
}

/* Words of the vector load at the hart's pc, from its state before the
 * step: the bytes that active elements read in each tile memory word
 * (zero for a word that nk_vlsu reads only around them), as its path reads
 * them. A unit-stride range in the tile's own memory is read word by word
 * from vstart to its end, one wholly outside it in aligned 64-byte blocks,
 * and every other access one element at a time. */
typedef struct {
  uint64_t word;
  uint8_t  bytes;
} vload_word_t;

static int add_word(vload_word_t *list, int count, uint64_t word, uint8_t bytes)
{
  if (!nk_mem_is_smem(word))
    return count;
  for (int i = 0; i < count; i++) {
    if (list[i].word == word) {
      list[i].bytes |= bytes;
      return count;
    }
  }
  if (count == NK_VLOAD_WORDS)
    return count;
  list[count].word = word;
  list[count].bytes = bytes;
  return count + 1;
}

static int vector_load_words(nk_model_t *m, int hart, vload_word_t *list)
{
  nk_hart_t *h = &m->hart[hart];
  uint32_t insn = (uint32_t)nk_mem_peek(m, h->pc, 4);
  int width = (insn >> 12) & 7;
  int mop = (insn >> 26) & 3;
  int field = (insn >> 20) & 31;
  int masked = !((insn >> 25) & 1);
  int nf = (int)(insn >> 29) + 1;
  int eb = width == 0 ? 1 : width == 5 ? 2 : width == 6 ? 4 : 8;
  int indexed = mop == 1 || mop == 3;
  int size = element_size(h, insn);
  uint64_t base = h->x[(insn >> 15) & 31];
  uint64_t count = h->vl;
  uint64_t lo = ~0ull, hi = 0;
  int words = 0;

  if ((insn & 0x7f) != 0x07 || (width != 0 && width < 5) || ((insn >> 28) & 1))
    return 0;
  if (mop == 0 && field == 8)
    count = (uint64_t)nf * NK_VLENB / (uint64_t)eb;
  else if (h->vtype >> 63)
    return 0;
  else if (mop == 0 && field == 0xb)
    count = (h->vl + 7) / 8;

  for (uint64_t i = h->vstart; i < count; i++) {
    uint64_t addr = base + i * (uint64_t)size;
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
    if (addr < lo)
      lo = addr;
    if (addr + (uint64_t)size - 1 > hi)
      hi = addr + (uint64_t)size - 1;
    if (masked && !((h->vreg[0][(i / 8) % NK_VLENB] >> (i % 8)) & 1))
      continue;
    for (uint64_t a = addr; a < addr + (uint64_t)size; a++)
      words = add_word(list, words, a & ~7ull, (uint8_t)(1u << (a & 7)));
  }
  if (mop != 0 || lo > hi || hi >= NK_PADDR_LIMIT)
    return words;

  uint64_t own = NK_SMEM_BASE + (uint64_t)hart * NK_TILE_MEM_SIZE;
  int inside = lo >= own && hi < own + NK_TILE_MEM_SIZE;
  int outside = hi < own || lo >= own + NK_TILE_MEM_SIZE;
  if (inside)
    for (uint64_t word = lo & ~7ull; word <= hi; word += 8)
      words = add_word(list, words, word, 0);
  else if (outside)
    for (uint64_t word = lo & ~63ull; word <= (hi | 63ull); word += 8)
      words = add_word(list, words, word, 0);
  return words;
}

static int vector_load_at_pc(nk_model_t *m, int hart)
{
  uint32_t insn = (uint32_t)nk_mem_peek(m, m->hart[hart].pc, 4);
  int width = (insn >> 12) & 7;

  return (insn & 0x7f) == 0x07 && (width == 0 || width >= 5);
}

/* A load's requests follow the retirement of the vector memory instruction
 * before it, so a read requested earlier belongs to an older one. */
static void vload_purge(nk_hart_t *h, uint64_t number)
{
  for (int i = 0; i < NK_VLOAD_READS; i++)
    if (h->vload_read[i].used && h->vload_read[i].epoch + 1 < number)
      h->vload_read[i].used = 0;
}

static nk_vload_read_t *oldest_read(nk_hart_t *h, uint64_t word)
{
  nk_vload_read_t *best = NULL;

  for (int i = 0; i < NK_VLOAD_READS; i++) {
    nk_vload_read_t *r = &h->vload_read[i];
    if (r->used && r->word == word && (!best || r->order < best->order))
      best = r;
  }
  return best;
}

/* The vector load at the hart's pc, its number among the hart's vector
 * memory instructions given, can be stepped once every tile memory word
 * that its active elements read has been read at its bank. */
int nk_vload_ready(nk_model_t *m, int hart, uint64_t number)
{
  nk_hart_t *h = &m->hart[hart];
  static vload_word_t list[NK_VLOAD_WORDS];

  if (!m->opt.vreq_observed || !vector_load_at_pc(m, hart))
    return 1;
  vload_purge(h, number);
  int words = vector_load_words(m, hart, list);
  for (int i = 0; i < words; i++)
    if (list[i].bytes && !oldest_read(h, list[i].word))
      return 0;
  return 1;
}

/* Gives the load the first read of each of its words. A word that its path
 * reads but no element needs takes its read away, or the next one to come
 * when it has not been performed yet, so that no younger load finds it. A
 * load that traps takes only the reads that have been performed. */
void nk_vload_take(nk_model_t *m, int hart, uint64_t number, int trapped)
{
  nk_hart_t *h = &m->hart[hart];
  static vload_word_t list[NK_VLOAD_WORDS];

  h->vtake_count = 0;
  if (!m->opt.vreq_observed || !vector_load_at_pc(m, hart))
    return;
  vload_purge(h, number);
  int words = vector_load_words(m, hart, list);
  for (int i = 0; i < words; i++) {
    nk_vload_read_t *r = oldest_read(h, list[i].word);
    if (r) {
      if (list[i].bytes & r->own_new && own_store_pending(m, hart, r->word, list[i].bytes))
        nk_model_report(m, "hart %d pc 0x%llx: vector load read bytes 0x%02x of word 0x%010llx "
                           "after a younger vector store of the hart wrote them",
                        hart, (unsigned long long)h->pc, list[i].bytes & r->own_new,
                        (unsigned long long)r->word);
      if (list[i].bytes) {
        int k = h->vtake_count++;
        h->vtake_word[k] = r->word;
        h->vtake_value[k] = r->value;
        h->vtake_before[k] = r->before;
        h->vtake_checked[k] = 0;
      }
      r->used = 0;
      continue;
    }
    if (trapped || list[i].bytes)
      continue;
    nk_vexp_t *next = NULL;
    for (int k = 0; k < NK_VEXP_QUEUE; k++) {
      nk_vexp_t *v = &h->vexp[k];
      if (v->used && !v->matched && !v->write && !v->discard && v->word == list[i].word &&
          v->epoch + 1 >= number && (!next || v->seq < next->seq))
        next = v;
    }
    if (next)
      next->discard = 1;
  }
}

/* The bytes of one loaded element from the words its reads found. The
 * bank's word must agree with the model's on every byte an element reads. */
void nk_vload_value(nk_model_t *m, int hart, uint64_t addr, int size, uint64_t *value)
{
  nk_hart_t *h = &m->hart[hart];

  for (int b = 0; b < size; b++) {
    uint64_t a = addr + (uint64_t)b;
    int k = 0;
    while (k < h->vtake_count && h->vtake_word[k] != (a & ~7ull))
      k++;
    if (k == h->vtake_count)
      continue;
    int offset = (int)(a & 7);
    uint64_t byte = (h->vtake_value[k] >> (8 * offset)) & 0xff;
    uint64_t field = 0xffull << (8 * b);
    *value = (*value & ~field) | (byte << (8 * b));
    if ((((h->vtake_before[k] >> (8 * offset)) & 0xff) != byte) &&
        !(h->vtake_checked[k] & (1u << offset))) {
      h->vtake_checked[k] = 0xff;
      nk_model_report(m, "hart %d pc 0x%llx: vector load read word 0x%010llx as 0x%016llx, "
                         "model 0x%016llx at that read",
                      hart, (unsigned long long)h->pc, (unsigned long long)h->vtake_word[k],
                      (unsigned long long)h->vtake_before[k],
                      (unsigned long long)h->vtake_value[k]);
    }
  }
}

void nk_vload_done(nk_model_t *m, int hart) { m->hart[hart].vtake_count = 0; }

/* ==========================================================================
 * Bank side
 * ========================================================================== */

/* Tile memory starts from unknown values and keeps them over a reset, so a
 * byte the model never wrote takes the bank's value. */
static void adopt_unknown_bytes(nk_model_t *m, uint64_t word, uint64_t before)
{
  uint8_t written = m->smem_written[(word - NK_SMEM_BASE) >> 3];
  uint8_t *bytes = &m->smem[word - NK_SMEM_BASE];

  for (int i = 0; i < 8; i++)
    if (!(written & (1u << i)))
      bytes[i] = (uint8_t)(before >> (8 * i));
}

/* A vector store's write of a word that one of the hart's older scalar
 * accesses has not reached yet. A plain load needs only to come first where
 * the store writes its bytes; a store, LR, SC or AMO of the word always
 * does. Vector reads are checked by check_vector_read_order. */
static void check_vector_store_order(nk_model_t *m, int hart, uint64_t word, unsigned mask,
                                     uint64_t seq)
{
  nk_hart_t *h = &m->hart[hart];

  for (int i = 0; i < NK_MOP_QUEUE; i++) {
    nk_mop_t *q = &h->ops[i];
    if (!q->used || q->word != word || q->seq >= seq)
      continue;
    unsigned bytes = ((1u << q->size) - 1u) << q->offset;
    if (q->op == NK_MOP_READ && !(mask & bytes))
      continue;
    nk_model_report(m, "hart %d: vector store wrote bytes 0x%02x of word 0x%010llx before the "
                       "older %s of bytes 0x%02x",
                    hart, mask, (unsigned long long)word, op_name(q->op), bytes);
  }
}

/* An AMO applied at a younger vector memory instruction's retirement, whose
 * bytes another hart wrote after that retirement and before the AMO's bank
 * access. The model takes the old bytes from the bank, as the AMO found
 * them, and performs the AMO on them again. */
static int redo_raced_amo(nk_model_t *m, int hart, nk_mop_t *q, int op, uint64_t word,
                          uint64_t model_old, uint64_t before, unsigned mask, uint64_t after)
{
  uint64_t v = extract(before, q->offset, q->size);

  if (op < NK_MOP_AMOSWAP || v == extract(q->before, q->offset, q->size) ||
      v != extract(model_old, q->offset, q->size))
    return 0;
  uint64_t expect = nk_amo_compute(op, q->size, v, q->wdata) & size_mask(q->size);
  if (extract(after, q->offset, q->size) != expect || mask != q->mask)
    nk_model_report(m, "bank word 0x%010llx became 0x%016llx after hart %d op %d, model 0x%016llx",
                    (unsigned long long)word, (unsigned long long)after, hart, op,
                    (unsigned long long)merge(before, q->offset, q->size, expect));
  clear_word_reservations(m, word);
  poke_bytes(m, word, after, mask);
  if (q->rd)
    m->hart[hart].x[q->rd] = nk_extend(v, q->size, q->sign);
  q->used = 0;
  retire_vector_ranges(&m->hart[hart], op, word);
  return 1;
}

int nk_model_bank_event(nk_model_t *m, int hart, int is_hart, int src, int op, uint64_t word,
                        uint64_t before, unsigned mask, uint64_t after)
{
  uint64_t before_mismatches = m->mismatches;

  /* A whole-word write does not read its bank, and the trace reports its
     old value as zero. */
  int unread = op == NK_MOP_WRITE && mask == 0xffu;

  if (nk_mem_is_smem(word) && !unread)
    adopt_unknown_bytes(m, word, before);
  uint64_t model_old = nk_mem_peek(m, word, 8);
  uint64_t seen_old = unread ? 0 : model_old;

  if (op == NK_MOP_FETCH || src == NK_BANK_SRC_REFILL)
    return 0;
  if (mask)
    vnew_release_word(m, word);

  /* requesters without a hart (nk_lhm) are outside the model, but their
     writes still clear the reservations of the word */
  if (!is_hart) {
    if (mask)
      clear_word_reservations(m, word);
    poke_bytes(m, word, after, mask);
    return 0;
  }

  nk_hart_t *h = &m->hart[hart];
  nk_mop_t *q = oldest(h->ops, op, word);
  nk_vexp_t *vector = NULL;

  if (op == NK_MOP_WRITE || op == NK_MOP_READ) {
    for (int i = 0; i < NK_VEXP_QUEUE; i++) {
      nk_vexp_t *v = &h->vexp[i];
      if (v->used && !v->matched && v->word == word && v->write == (op == NK_MOP_WRITE) &&
          (!vector || v->inst < vector->inst))
        vector = v;
    }
  }

  /* A local access names its requester. A remote one does not, so one
     hart's scalar and vector accesses to a word are told apart by age. */
  if (src == NK_BANK_SRC_CORE)
    vector = NULL;
  else if (src == NK_BANK_SRC_VLSU)
    q = NULL;
  else if (q && vector && vector->inst < q->seq)
    q = NULL;

  if (q && q->applied && redo_raced_amo(m, hart, q, op, word, model_old, before, mask, after))
    return m->mismatches != before_mismatches;
  if (q && q->applied) {
    if (op == NK_MOP_SC && (mask != 0) != (q->mask != 0))
      nk_model_report(m, "hart %d: SC at 0x%010llx %s, model expected it to %s", hart,
                      (unsigned long long)word, mask ? "succeeded" : "failed",
                      q->mask ? "succeed" : "fail");
    uint64_t known = 0;
    uint64_t stored = size_mask(q->size) << (8 * q->offset);
    for (int i = 0; i < 8; i++)
      if (q->known & (1u << i))
        known |= 0xffull << (8 * i);
    if (!unread && (before & known & ~stored) != (q->before & known & ~stored))
      nk_model_report(m, "bank word 0x%010llx held 0x%016llx before hart %d op %d, model 0x%016llx",
                      (unsigned long long)word, (unsigned long long)before, hart, op,
                      (unsigned long long)q->before);
    if ((after & (known | stored)) != (q->after & (known | stored)))
      nk_model_report(m, "bank word 0x%010llx became 0x%016llx after hart %d op %d, model 0x%016llx",
                      (unsigned long long)word, (unsigned long long)after, hart, op,
                      (unsigned long long)q->after);
    q->used = 0;
    retire_vector_ranges(h, op, word);
    return m->mismatches != before_mismatches;
  }

  if (q) {
    uint64_t v = extract(model_old, q->offset, q->size);
    uint64_t compared = reads_only(op) ? size_mask(q->size) << (8 * q->offset) : ~0ull;
    uint64_t model_new;
    uint64_t result;
    int wrote;

    if (q->passed) {
      v = extract(q->passed_word, q->offset, q->size);
      seen_old = q->passed_word;
    }
    if (op == NK_MOP_READ && ((seen_old ^ before) & compared) &&
        vold_explains(m, hart, word, model_old, before, compared)) {
      v = extract(before, q->offset, q->size);
      seen_old = before;
    }
    if ((seen_old ^ before) & compared)
      nk_model_report(m, "bank word 0x%010llx held 0x%016llx before hart %d op %d, model 0x%016llx",
                      (unsigned long long)word, (unsigned long long)before, hart, op,
                      (unsigned long long)seen_old);
    model_new = perform(m, hart, q, op, model_old, v, &wrote, &result);
    if (op == NK_MOP_LR)
      nk_resv_set(m, hart, word);
    if (op == NK_MOP_SC && wrote != (mask != 0))
      nk_model_report(m, "hart %d: SC at 0x%010llx %s, model expected it to %s", hart,
                      (unsigned long long)word, mask ? "succeeded" : "failed",
                      wrote ? "succeed" : "fail");
    if (wrote) {
      if (model_new != after)
        nk_model_report(m, "bank word 0x%010llx became 0x%016llx after hart %d op %d, model 0x%016llx",
                        (unsigned long long)word, (unsigned long long)after, hart, op,
                        (unsigned long long)model_new);
      clear_word_reservations(m, word);
      poke_bytes(m, word, model_new, ((1u << q->size) - 1u) << q->offset);
    }
    if (q->rd && op != NK_MOP_WRITE) {
      h->x[q->rd] = result;
      h->pending_rd &= ~(1u << q->rd);
    }
    q->used = 0;
    retire_vector_ranges(h, op, word);
    return m->mismatches != before_mismatches;
  }

  /* a vector access; a store was applied at its step, and a load takes
     its words from the reads recorded here */
  if (vector) {
    if (op == NK_MOP_READ)
      check_vector_read_order(m, hart, word, vector->seq);
    if (op == NK_MOP_WRITE && mask) {
      check_vector_store_order(m, hart, word, mask, vector->seq);
      vnew_note(m, hart, word, after, mask, vector->epoch);
      clear_word_reservations(m, word);
    }
    vector->used = 0;
    if (op == NK_MOP_WRITE)
      vold_release(m, hart, word);
    if (op == NK_MOP_READ && m->opt.vreq_observed && nk_mem_is_smem(word) &&
        !vector->discard)
      vload_record(m, hart, word, model_old, before, vector->epoch);
    return 0;
  }
  if (op == NK_MOP_READ && in_vector_range(h, word))
    return 0;

  /* a repeated SC that the model took as failed in the core */
  if (op == NK_MOP_SC && h->sc_open && h->sc_open_word == word) {
    h->sc_open = 0;
    if (seen_old != before)
      nk_model_report(m, "bank word 0x%010llx held 0x%016llx before hart %d op %d, model 0x%016llx",
                      (unsigned long long)word, (unsigned long long)before, hart, op,
                      (unsigned long long)seen_old);
    int success = nk_resv_take(m, hart, word);
    if (success != (mask != 0))
      nk_model_report(m, "hart %d: SC at 0x%010llx %s, model expected it to %s", hart,
                      (unsigned long long)word, mask ? "succeeded" : "failed",
                      success ? "succeed" : "fail");
    if (mask) {
      clear_word_reservations(m, word);
      poke_bytes(m, word, after, mask);
    }
    return m->mismatches != before_mismatches;
  }
  if (op != NK_MOP_READ && op != NK_MOP_WRITE)
    h->sc_open = 0;

  /* performed before the model stepped it; a read is compared at its step,
     where its bytes are known, against the word the model held here, or the
     bank's word where another hart's vector store explains it */
  if (op == NK_MOP_READ && seen_old != before && vold_explains(m, hart, word, model_old, before, ~0ull))
    seen_old = before;
  if (!reads_only(op) && seen_old != before)
    nk_model_report(m, "bank word 0x%010llx held 0x%016llx before hart %d op %d, model 0x%016llx",
                    (unsigned long long)word, (unsigned long long)before, hart, op,
                    (unsigned long long)seen_old);
  nk_mop_t *e = free_slot(m, h->early, hart);
  if (!e)
    return 1;
  memset(e, 0, sizeof *e);
  e->used = 1;
  e->op = op;
  e->word = word;
  e->before = before;
  e->after = after;
  e->mask = (uint8_t)mask;
  e->model_word = seen_old;
  e->seq = h->seq++;

  if (op == NK_MOP_LR) {
    nk_resv_set(m, hart, word);
  } else if (op == NK_MOP_SC) {
    int success = nk_resv_take(m, hart, word);
    if (success != (mask != 0))
      nk_model_report(m, "hart %d: SC at 0x%010llx %s, model expected it to %s", hart,
                      (unsigned long long)word, mask ? "succeeded" : "failed",
                      success ? "succeed" : "fail");
  }
  if (mask) {
    clear_word_reservations(m, word);
    poke_bytes(m, word, after, mask);
  }
  return m->mismatches != before_mismatches;
}

/* ==========================================================================
 * Late register writes from the design
 * ========================================================================== */

int nk_model_late_write(nk_model_t *m, int hart, int rd, uint64_t value)
{
  nk_hart_t *h = &m->hart[hart];

  if (rd == 0)
    return 0;
  if (h->nondet_rd & (1u << rd)) {
    h->nondet_rd &= ~(1u << rd);
    h->x[rd] = value;
    return 0;
  }
  if (h->pending_rd & (1u << rd)) {
    nk_model_report(m, "hart %d: x%d written late before its bank performed the access", hart, rd);
    return 1;
  }
  h->vscalar_rd &= ~(1u << rd);
  if (h->x[rd] != value) {
    nk_model_report(m, "hart %d: late write x%d = 0x%016llx, model 0x%016llx (pc 0x%llx)", hart,
                    rd, (unsigned long long)value, (unsigned long long)h->x[rd],
                    (unsigned long long)h->rd_pc[rd]);
    return 1;
  }
  return 0;
}
