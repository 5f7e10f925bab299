/* ==========================================================================
 * nk_dpi.c : testbench side of the model and the DRAM image
 * ========================================================================== */
#include <stdlib.h>
#include <string.h>

#include "nk_model.h"

/* Only plain C types cross the DPI boundary, so svdpi.h is not needed. */

#define CONFIG_MAX 4096

static nk_model_t *model;
static nk_model_t *dram;          /* the design's DRAM, kept by the AXI slave */
static uint32_t    config_offset[CONFIG_MAX];
static uint32_t    config_value[CONFIG_MAX];
static int         config_count;
static uint64_t    entry_pc;
static uint64_t    tohost_addr;
static int         tohost_seen;
static uint64_t    tohost_value;
static uint64_t    retired[NK_HARTS];
static int         trace_on;

static void held_clear(void);

/* ==========================================================================
 * Setup
 * ========================================================================== */

int nk_dpi_init(const char *elf, int ordered, int trace)
{
  if (model)
    nk_model_destroy(model);
  if (dram)
    nk_model_destroy(dram);
  dram = nk_model_create();
  model = nk_model_create();
  model->opt.ordered = ordered;
  model->opt.vreq_observed = ordered;
  model->opt.commit_at_copy = 1;
  model->opt.sc_repeat = NK_SC_REPEAT_DESIGN;
  model->log = stdout;
  trace_on = trace;
  memset(retired, 0, sizeof retired);
  held_clear();
  tohost_seen = 0;
  nk_cover_clear();

  if (nk_elf_load(model, elf, &entry_pc) || nk_elf_load(dram, elf, &entry_pc))
    return 1;
  if (!nk_elf_symbol(elf, "tohost", &tohost_addr)) {
    printf("nk_dpi: %s has no tohost symbol\n", elf);
    return 1;
  }
  model->tohost_valid = 0;
  nk_bus_error_from_elf(model, elf);
  nk_bus_error_from_elf(dram, elf);
  for (int t = 0; t < NK_HARTS; t++)
    model->boot_addr[t] = entry_pc;
  return 0;
}

/* A configuration list of the program, read by the testbench: section
 * .nk_config before the harts start, .nk_config_run while they run. */
int nk_dpi_config_load_section(const char *elf, const char *section)
{
  config_count = 0;
  FILE *f = fopen(elf, "rb");
  if (!f)
    return -1;
  fseek(f, 0, SEEK_END);
  long size = ftell(f);
  fseek(f, 0, SEEK_SET);
  uint8_t *buf = malloc((size_t)size);
  if (!buf || fread(buf, 1, (size_t)size, f) != (size_t)size) {
    fclose(f);
    free(buf);
    return -1;
  }
  fclose(f);

  uint64_t shoff;
  uint16_t shentsize, shnum, shstrndx;
  memcpy(&shoff, buf + 0x28, 8);
  memcpy(&shentsize, buf + 0x3a, 2);
  memcpy(&shnum, buf + 0x3c, 2);
  memcpy(&shstrndx, buf + 0x3e, 2);
  uint64_t names_off;
  memcpy(&names_off, buf + shoff + (uint64_t)shstrndx * shentsize + 0x18, 8);
  for (int s = 0; s < shnum; s++) {
    const uint8_t *sh = buf + shoff + (uint64_t)s * shentsize;
    uint32_t name;
    uint64_t offset, length;
    memcpy(&name, sh, 4);
    memcpy(&offset, sh + 0x18, 8);
    memcpy(&length, sh + 0x20, 8);
    if (strcmp((const char *)buf + names_off + name, section) != 0)
      continue;
    for (uint64_t k = 0; k + 8 <= length && config_count < CONFIG_MAX; k += 8) {
      memcpy(&config_offset[config_count], buf + offset + k, 4);
      memcpy(&config_value[config_count], buf + offset + k + 4, 4);
      config_count++;
    }
  }
  free(buf);
  return config_count;
}

int nk_dpi_config_load(const char *elf) { return nk_dpi_config_load_section(elf, ".nk_config"); }

int nk_dpi_config_offset(int index) { return (int)config_offset[index]; }
int nk_dpi_config_value(int index) { return (int)config_value[index]; }
long long nk_dpi_entry(void) { return (long long)entry_pc; }

/* Mirrors one configuration write of the testbench into the model. */
void nk_dpi_cfg_write(int offset, int value)
{
  nk_cfg_write(model, (uint32_t)offset, (uint32_t)value);
}

void nk_dpi_tick(void) { nk_model_tick(model, 1); }

/* nk_part has copied the shadow table (its icache_inv pulse, or the end of
 * the commit seen through STATUS). */
void nk_dpi_commit_copied(void) { nk_commit_apply(model); }

int nk_dpi_is_bus_error(long long addr)
{
  for (int i = 0; i < dram->bus_errors; i++)
    if (dram->bus_error_block[i] == ((uint64_t)addr >> 6))
      return 1;
  return 0;
}

/* ==========================================================================
 * DRAM image behind the AXI slave, in 32-byte beats as eight words
 * ========================================================================== */

void nk_dpi_dram_read(long long addr, unsigned int *words)
{
  for (int i = 0; i < 8; i++)
    words[i] = (uint32_t)nk_mem_peek(dram, (uint64_t)addr + 4u * (unsigned)i, 4);
}

void nk_dpi_dram_write(long long addr, const unsigned int *words, unsigned int strobe)
{
  for (int i = 0; i < 32; i++) {
    if (!(strobe & (1u << i)))
      continue;
    uint8_t byte = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
    nk_mem_write_bytes(dram, (uint64_t)addr + (uint64_t)i, &byte, 1);
  }
  uint64_t base = (uint64_t)addr;
  if (tohost_addr >= base && tohost_addr + 8 <= base + 32 &&
      (strobe >> (tohost_addr - base) & 0xffu)) {
    uint64_t value = nk_mem_peek(dram, tohost_addr, 8);
    if (value) {
      tohost_seen = 1;
      tohost_value = value;
    }
  }
}

int nk_dpi_tohost_seen(void) { return tohost_seen; }
long long nk_dpi_tohost_value(void) { return (long long)tohost_value; }

/* ==========================================================================
 * Retire and late-write comparison
 * ========================================================================== */

static void report_retire(int hart, const char *what, uint64_t design, uint64_t model_value,
                          uint64_t pc)
{
  nk_model_report(model, "hart %d pc 0x%llx: %s design 0x%llx, model 0x%llx", hart,
                  (unsigned long long)pc, what, (unsigned long long)design,
                  (unsigned long long)model_value);
}

int nk_dpi_retire(int hart, long long pc, int insn, int trap, int intr, long long cause,
                  long long tval, int rd_we, int rd, long long rd_data, int rd_late,
                  long long cycle)
{
  uint64_t before = model->mismatches;
  nk_commit_t c;

  if (trap && intr) {
    if (!nk_hart_interrupt(model, hart, (uint64_t)cause, &c))
      nk_model_report(model, "hart %d pc 0x%llx: design took interrupt 0x%llx that the model has disabled",
                      hart, (unsigned long long)pc, (unsigned long long)cause);
    if (c.pc != (uint64_t)pc)
      report_retire(hart, "interrupted pc", (uint64_t)pc, c.pc, (uint64_t)pc);
  } else {
    /* a repeated SC may have failed in the core or gone to its bank */
    model->hart[hart].sc_hint = rd == 0 || trap ? -1 : rd_late ? 1 : rd_we ? 0 : -1;
    nk_hart_step(model, hart, &c);
    model->hart[hart].sc_hint = -1;
    if (c.pc != (uint64_t)pc)
      report_retire(hart, "pc", (uint64_t)pc, c.pc, (uint64_t)pc);
    if (!c.trap || c.cause != NK_CAUSE_FETCH_ACCESS) {
      if (c.insn != (uint32_t)insn)
        report_retire(hart, "instruction", (uint32_t)insn, c.insn, (uint64_t)pc);
    }
    if (c.trap != (trap != 0))
      report_retire(hart, "trap", (uint64_t)trap, (uint64_t)c.trap, (uint64_t)pc);
    if (c.trap && trap) {
      if (c.cause != (uint64_t)cause)
        report_retire(hart, "mcause", (uint64_t)cause, c.cause, (uint64_t)pc);
      if (c.tval != (uint64_t)tval)
        report_retire(hart, "mtval", (uint64_t)tval, c.tval, (uint64_t)pc);
    }
    if (!c.trap && !trap) {
      int model_now = c.rd_valid && !c.rd_pending && !c.nondet;
      int model_late = c.rd_valid && (c.rd_pending || c.nondet);
      if (rd_we && rd != 0) {
        if (c.nondet && c.rd == rd) {
          model->hart[hart].x[rd] = (uint64_t)rd_data;
          if (((uint32_t)insn >> 20) == 0x344) {
            uint64_t bit = 1ull << NK_IRQ_BARRIER;
            model->hart[hart].mip_soft = (model->hart[hart].mip_soft & ~bit) |
                                         ((uint64_t)rd_data & bit);
          }
        } else if (!c.rd_valid || c.rd != rd) {
          report_retire(hart, "destination", (uint64_t)rd, (uint64_t)c.rd, (uint64_t)pc);
        } else if (c.rd_pending) {
          report_retire(hart, "early write of a pending register", (uint64_t)rd, (uint64_t)c.rd,
                        (uint64_t)pc);
        } else if (c.rd_value != (uint64_t)rd_data) {
          report_retire(hart, "rd value", (uint64_t)rd_data, c.rd_value, (uint64_t)pc);
        }
      } else if (rd_late && rd != 0) {
        if (!c.rd_valid || c.rd != rd)
          report_retire(hart, "late destination", (uint64_t)rd, (uint64_t)c.rd, (uint64_t)pc);
      } else if (model_now || model_late) {
        /* loads and vector scalar results may be written late without the
           late flag only when the destination is x0 */
        if (c.rd != 0)
          report_retire(hart, "missing write of x", (uint64_t)0, (uint64_t)c.rd, (uint64_t)pc);
      }
    }
  }
  retired[hart]++;
  nk_cover_retire(model, hart, (uint64_t)pc, (uint32_t)insn, trap, (uint64_t)cycle);
  if (trace_on) {
    printf("%lld ", cycle);
    nk_commit_print(stdout, &c);
  }
  return model->mismatches != before;
}

int nk_dpi_late(int hart, int rd, long long data)
{
  return nk_model_late_write(model, hart, rd, (uint64_t)data);
}

int nk_dpi_bank(int tile, int bank, int src, int op, int row, int hart, int is_hart,
                long long before, int wmask, long long after)
{
  uint64_t word = NK_SMEM_BASE + (uint64_t)tile * NK_TILE_MEM_SIZE + ((uint64_t)row << 6) +
                  ((uint64_t)bank << 3);
  nk_cover_bank(model, hart, is_hart, op, word, (unsigned)wmask & 0xffu);
  if (!model->opt.ordered)
    return 0;
  return nk_model_bank_event(model, hart, is_hart, src, op, word, (uint64_t)before,
                             (unsigned)wmask & 0xffu, (uint64_t)after);
}

/* ==========================================================================
 * Tile memory as the banks hold it, dumped by the bound backdoor
 * ========================================================================== */

static uint64_t     design_smem[NK_SMEM_SIZE / 8];
static unsigned int dump_epoch;
static uint32_t     dump_tiles;

int nk_dpi_smem_dump_epoch(void) { return (int)dump_epoch; }

/* Starts a dump of every tile memory; the tiles answer at the next edge. */
void nk_dpi_smem_dump_request(void)
{
  dump_epoch++;
  dump_tiles = 0;
}

void nk_dpi_smem_design_word(int tile, int bank, int row, long long value)
{
  uint64_t index = ((uint64_t)tile * NK_TILE_MEM_SIZE + ((uint64_t)row << 6) +
                    ((uint64_t)bank << 3)) >> 3;
  if (tile >= 0 && tile < NK_HARTS && index < NK_SMEM_SIZE / 8)
    design_smem[index] = (uint64_t)value;
}

void nk_dpi_smem_dump_done(int tile, int epoch)
{
  if ((unsigned)epoch == dump_epoch && tile >= 0 && tile < NK_HARTS)
    dump_tiles |= 1u << tile;
}

/* Compares every byte the model wrote since the start or the last reset
 * with the dump. A tile that did not answer counts as a difference. */
int nk_dpi_smem_compare(void)
{
  int differences = 0;

  if (dump_tiles != 0xffffu) {
    printf("nk_dpi: tile memory dump incomplete, tiles 0x%04x answered\n", dump_tiles);
    differences++;
  }
  for (uint64_t index = 0; index < NK_SMEM_SIZE / 8; index++) {
    uint8_t written = model->smem_written[index];
    if (!written)
      continue;
    uint64_t addr = NK_SMEM_BASE + (index << 3);
    uint64_t mask = 0;
    for (int i = 0; i < 8; i++)
      if (written & (1u << i))
        mask |= 0xffull << (8 * i);
    uint64_t expect = nk_mem_peek(model, addr, 8);
    if ((design_smem[index] & mask) != (expect & mask)) {
      if (differences < 16)
        printf("nk_dpi: tile memory 0x%010llx design 0x%016llx, model 0x%016llx, bytes %02x\n",
               (unsigned long long)addr, (unsigned long long)design_smem[index],
               (unsigned long long)expect, written);
      differences++;
    }
  }
  return differences;
}

/* ==========================================================================
 * Final state
 * ========================================================================== */

typedef struct {
  uint64_t addr;
  uint64_t design;
  uint64_t model;
} dram_difference_t;

static int by_address(const void *a, const void *b)
{
  uint64_t x = ((const dram_difference_t *)a)->addr;
  uint64_t y = ((const dram_difference_t *)b)->addr;
  return x < y ? -1 : x > y;
}

/* The lowest 16 differing words are printed in address order, so the first
   failing result of a program is among them. */
int nk_dpi_dram_compare(void)
{
  uint64_t cursor = 0, page;
  const uint8_t *bytes;
  dram_difference_t *list = NULL;
  size_t count = 0, room = 0;

  /* every page either side touched */
  for (int side = 0; side < 2; side++) {
    nk_model_t *from = side ? dram : model;
    nk_model_t *other = side ? model : dram;
    cursor = 0;
    while (nk_mem_page_next(from, &cursor, &page, &bytes)) {
      if (page < NK_DRAM_BASE || (side && nk_mem_has_page(model, page)))
        continue;
      for (uint32_t i = 0; i < NK_PAGE_BYTES; i += 8) {
        if (page + i == tohost_addr)
          continue;
        uint64_t a = nk_mem_peek(from, page + i, 8);
        uint64_t b = nk_mem_peek(other, page + i, 8);
        if (a == b)
          continue;
        if (count == room) {
          room = room ? 2 * room : 256;
          dram_difference_t *grown = realloc(list, room * sizeof *list);
          if (!grown) {
            printf("nk_dpi: DRAM comparison out of memory after %zu differences\n", count);
            free(list);
            return (int)count + 1;
          }
          list = grown;
        }
        list[count].addr = page + i;
        list[count].design = side ? a : b;
        list[count].model = side ? b : a;
        count++;
      }
    }
  }

  qsort(list, count, sizeof *list, by_address);
  for (size_t k = 0; k < count && k < 16; k++)
    printf("nk_dpi: DRAM 0x%010llx design 0x%016llx, model 0x%016llx\n",
           (unsigned long long)list[k].addr, (unsigned long long)list[k].design,
           (unsigned long long)list[k].model);
  free(list);
  return (int)count;
}

long long nk_dpi_mismatches(void) { return (long long)model->mismatches; }
nk_model_t *nk_dpi_model(void) { return model; }
long long nk_dpi_retired(int hart) { return (long long)retired[hart]; }

/* Accesses that still wait for a bank event at the end, retirements held
 * behind a vector load whose reads never came, and SC accesses at a bank
 * that no retired SC claimed. */
static int held_total(void);

int nk_dpi_unperformed(void)
{
  int count = held_total();
  for (int t = 0; t < NK_HARTS; t++) {
    for (int i = 0; i < NK_MOP_QUEUE; i++) {
      count += model->hart[t].ops[i].used;
      count += model->hart[t].early[i].used && model->hart[t].early[i].op == NK_MOP_SC;
    }
  }
  return count;
}

/* ==========================================================================
 * Per-cycle event queues: the monitors push in any order, and the top
 * processes bank events, then retirements, then late writes
 * ========================================================================== */

#define QUEUE_MAX 2048

typedef struct {
  int       hart;
  long long a, b, c, d, e;
  int       i0, i1, i2, i3, i4, i5;
} event_t;

static event_t vreq_q[QUEUE_MAX], bank_q[QUEUE_MAX], retire_q[QUEUE_MAX], late_q[QUEUE_MAX];
static int     vreq_n, bank_n, retire_n, late_n;

static event_t *push(event_t *queue, int *count)
{
  if (*count >= QUEUE_MAX) {
    nk_model_report(model, "nk_dpi: more than %d events in one cycle", QUEUE_MAX);
    return NULL;
  }
  return &queue[(*count)++];
}

/* A handshake on a port of nk_vlsu that was not blocked. */
void nk_dpi_push_vreq(int hart, long long addr, int bytes, int write)
{
  event_t *e = push(vreq_q, &vreq_n);
  if (!e)
    return;
  e->hart = hart;
  e->a = addr;
  e->i0 = bytes;
  e->i1 = write;
}

void nk_dpi_push_bank(int tile, int bank, int src, int op, int row, int hart, int is_hart,
                      long long before, int wmask, long long after)
{
  event_t *e = push(bank_q, &bank_n);
  if (!e)
    return;
  e->c = src;
  e->i0 = tile;
  e->i1 = bank;
  e->i2 = op;
  e->i3 = row;
  e->hart = hart;
  e->i4 = is_hart;
  e->a = before;
  e->i5 = wmask;
  e->b = after;
}

void nk_dpi_push_retire(int hart, long long pc, int insn, int trap, int intr, long long cause,
                        long long tval, int rd_we, int rd, long long rd_data, int rd_late)
{
  event_t *e = push(retire_q, &retire_n);
  if (!e)
    return;
  e->hart = hart;
  e->a = pc;
  e->i0 = insn;
  e->i1 = trap;
  e->i2 = intr;
  e->b = cause;
  e->c = tval;
  e->i3 = rd_we;
  e->i4 = rd;
  e->d = rd_data;
  e->i5 = rd_late;
}

void nk_dpi_push_late(int hart, int rd, long long data)
{
  event_t *e = push(late_q, &late_n);
  if (!e)
    return;
  e->hart = hart;
  e->i0 = rd;
  e->a = data;
}

/* ==========================================================================
 * Retirements held behind a vector load whose bank reads are still to come
 * ========================================================================== */

/* A vector load may retire before or after its bank reads, and the model
 * takes each word from its read, so a hart is not stepped past such a load
 * until the words its elements need have been read. Its later retirements
 * and late writes wait in order. */
#define HELD_MAX 4096

typedef struct {
  int      late;
  event_t  e;
  uint64_t number;        /* vector memory instructions retired up to this one */
  long long cycle;
} held_t;

static held_t held[NK_HARTS][HELD_MAX];
static int    held_head[NK_HARTS];
static int    held_count[NK_HARTS];

static void held_clear(void)
{
  memset(held_head, 0, sizeof held_head);
  memset(held_count, 0, sizeof held_count);
}

static int vector_memory_insn(uint32_t insn)
{
  int width = (insn >> 12) & 7;
  return ((insn & 0x7f) == 0x07 || (insn & 0x7f) == 0x27) && (width == 0 || width >= 5);
}

static int retire_ready(const event_t *e, uint64_t number)
{
  return e->i1 || nk_vload_ready(model, e->hart, number);
}

static int retire_now(const event_t *e, uint64_t number, long long cycle)
{
  int step = !(e->i1 && e->i2);

  if (step)
    nk_vload_take(model, e->hart, number, e->i1 != 0);
  int bad = nk_dpi_retire(e->hart, e->a, e->i0, e->i1, e->i2, e->b, e->c, e->i3, e->i4, e->d,
                          e->i5, cycle);
  nk_vload_done(model, e->hart);
  return bad;
}

static int hold(int hart, int late, const event_t *e, uint64_t number, long long cycle)
{
  if (held_count[hart] == HELD_MAX) {
    nk_model_report(model, "hart %d: more than %d events held behind a vector load", hart,
                    HELD_MAX);
    return 1;
  }
  held_t *slot = &held[hart][(held_head[hart] + held_count[hart]) % HELD_MAX];
  slot->late = late;
  slot->e = *e;
  slot->number = number;
  slot->cycle = cycle;
  held_count[hart]++;
  return 0;
}

static int held_total(void)
{
  int count = 0;
  for (int t = 0; t < NK_HARTS; t++)
    count += held_count[t];
  return count;
}

static int release_held(int hart)
{
  int bad = 0;

  while (held_count[hart]) {
    held_t *head = &held[hart][held_head[hart]];
    if (head->late)
      bad += nk_dpi_late(hart, head->e.i0, head->e.a);
    else if (retire_ready(&head->e, head->number))
      bad += retire_now(&head->e, head->number, head->cycle);
    else
      break;
    held_head[hart] = (held_head[hart] + 1) % HELD_MAX;
    held_count[hart]--;
  }
  return bad;
}

static int retire_arrived(const event_t *e, long long cycle)
{
  nk_hart_t *h = &model->hart[e->hart];

  if (!(e->i1 && e->i2) && vector_memory_insn((uint32_t)e->i0))
    h->vm_retired++;
  if (held_count[e->hart] || !retire_ready(e, h->vm_retired))
    return hold(e->hart, 0, e, h->vm_retired, cycle);
  return retire_now(e, h->vm_retired, cycle);
}

static int late_arrived(const event_t *e, long long cycle)
{
  if (held_count[e->hart])
    return hold(e->hart, 1, e, 0, cycle);
  return nk_dpi_late(e->hart, e->i0, e->a);
}

/* Memory events (bank accesses, vector requests, late writes) so far, which
 * the testbench watches to see the cluster go quiet after the program end. */
static long long memory_events;

long long nk_dpi_memory_events(void) { return memory_events; }

/* Returns the number of events that disagreed with the model. */
int nk_dpi_flush(long long cycle)
{
  int bad = 0;

  memory_events += vreq_n + bank_n + late_n;

  for (int i = 0; i < vreq_n; i++)
    nk_model_vector_request(model, vreq_q[i].hart, (uint64_t)vreq_q[i].a,
                            (uint64_t)vreq_q[i].i0, vreq_q[i].i1);
  for (int i = 0; i < bank_n; i++) {
    event_t *e = &bank_q[i];
    bad += nk_dpi_bank(e->i0, e->i1, (int)e->c, e->i2, e->i3, e->hart, e->i4, e->a, e->i5, e->b);
  }
  for (int hart = 0; hart < NK_HARTS; hart++)
    bad += release_held(hart);
  for (int hart = 0; hart < NK_HARTS; hart++) {
    for (int i = 0; i < retire_n; i++) {
      event_t *e = &retire_q[i];
      if (e->hart == hart)
        bad += retire_arrived(e, cycle);
    }
  }
  for (int i = 0; i < late_n; i++)
    bad += late_arrived(&late_q[i], cycle);
  vreq_n = bank_n = retire_n = late_n = 0;
  return bad;
}

/* ==========================================================================
 * Reset in mid-run: the design keeps its RAMs, so the model takes them over
 * ========================================================================== */

void nk_dpi_reset(const char *elf)
{
  uint64_t cursor = 0, page;
  const uint8_t *bytes;
  nk_options_t options = model->opt;
  FILE *log = model->log;
  uint64_t mismatches = model->mismatches;

  /* a fresh model that takes over the design's DRAM; tile memory bytes are
     adopted from the banks as they are reached */
  nk_model_destroy(model);
  model = nk_model_create();
  model->opt = options;
  model->log = log;
  model->mismatches = mismatches;
  while (nk_mem_page_next(dram, &cursor, &page, &bytes))
    nk_mem_write_bytes(model, page, bytes, NK_PAGE_BYTES);
  nk_elf_load(model, elf, &entry_pc);
  nk_elf_load(dram, elf, &entry_pc);
  nk_bus_error_from_elf(model, elf);
  for (int t = 0; t < NK_HARTS; t++)
    model->boot_addr[t] = entry_pc;
  tohost_seen = 0;
  memset(retired, 0, sizeof retired);
  vreq_n = bank_n = retire_n = late_n = 0;
  held_clear();
}
