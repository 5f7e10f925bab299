/* ==========================================================================
 * nk_iss.c : standalone instruction-set simulator on the model
 * ========================================================================== */
#include <stdlib.h>
#include <string.h>

#include "nk_bankemu.h"
#include "nk_cosim_check.h"

#define FETCH_EN_OFFSET 0x0010u

static void usage(void)
{
  fprintf(stderr, "usage: nk_iss [--log FILE [--log-vector]] [--max-steps N] [--fractional-lmul] "
                  "[--ordered SEED | --cosim SEED] PROGRAM.elf\n");
  exit(2);
}

/* ---------------------------------------------------------------- vector state log */
/* Vector state of one hart as last logged. Logging starts at the first
   change after the hart enters main, with the whole state, so that programs
   whose main runs no vector instruction log none. */
typedef struct {
  int      armed;
  int      full;
  uint8_t  vreg[32][NK_VLENB];
  uint64_t vl;
  uint64_t vtype;
  uint64_t vstart;
  uint32_t vxrm;
  uint32_t vxsat;
} vector_view_t;

static void vector_snapshot(vector_view_t *view, const nk_hart_t *h)
{
  memcpy(view->vreg, h->vreg, sizeof view->vreg);
  view->vl = h->vl;
  view->vtype = h->vtype;
  view->vstart = h->vstart;
  view->vxrm = h->vxrm;
  view->vxsat = h->vxsat;
}

/* Registers print with their highest byte first, as QEMU prints them. */
static void vector_log(FILE *f, int hart, const nk_hart_t *h, vector_view_t *view)
{
  int csr_changed = view->vl != h->vl || view->vtype != h->vtype || view->vstart != h->vstart ||
                    view->vxrm != h->vxrm || view->vxsat != h->vxsat;
  int reg_changed = memcmp(view->vreg, h->vreg, sizeof view->vreg) != 0;

  if (!csr_changed && !reg_changed)
    return;
  for (int r = 0; r < 32; r++) {
    if (view->full && !memcmp(view->vreg[r], h->vreg[r], NK_VLENB))
      continue;
    fprintf(f, "core %2d: + v%d ", hart, r);
    for (int b = NK_VLENB - 1; b >= 0; b--)
      fprintf(f, "%02x", h->vreg[r][b]);
    fprintf(f, "\n");
  }
  if (csr_changed || !view->full)
    fprintf(f, "core %2d: + vl 0x%llx vtype 0x%llx vstart 0x%llx vxsat 0x%x vxrm 0x%x\n", hart,
            (unsigned long long)h->vl, (unsigned long long)h->vtype,
            (unsigned long long)h->vstart, h->vxsat, h->vxrm);
  view->full = 1;
  vector_snapshot(view, h);
}

/* Moves mtime forward to the next timer compare of a waiting hart. */
static int skip_to_timer(nk_model_t *m)
{
  uint64_t next = ~0ull;

  for (int t = 0; t < NK_HARTS; t++) {
    nk_hart_t *h = &m->hart[t];
    if (h->enabled && !h->halted && h->wfi && (h->mie & (1ull << NK_IRQ_MTI)) &&
        m->mtimecmp[t] < next)
      next = m->mtimecmp[t];
  }
  if (next == ~0ull || next <= m->mtime)
    return 0;
  m->mtime = next;
  return 1;
}

int main(int argc, char **argv)
{
  const char *program = NULL;
  const char *log_path = NULL;
  uint64_t max_steps = 20000000;
  int fractional = 0;
  int ordered = 0;
  int cosim = 0;
  int log_vector = 0;
  uint32_t order_seed = 0;

  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--log") && i + 1 < argc)
      log_path = argv[++i];
    else if (!strcmp(argv[i], "--log-vector"))
      log_vector = 1;
    else if (!strcmp(argv[i], "--max-steps") && i + 1 < argc)
      max_steps = strtoull(argv[++i], NULL, 0);
    else if (!strcmp(argv[i], "--fractional-lmul"))
      fractional = 1;
    else if (!strcmp(argv[i], "--cosim") && i + 1 < argc) {
      cosim = 1;
      order_seed = (uint32_t)strtoul(argv[++i], NULL, 0);
    } else if (!strcmp(argv[i], "--ordered") && i + 1 < argc) {
      ordered = 1;
      order_seed = (uint32_t)strtoul(argv[++i], NULL, 0);
    }
    else if (argv[i][0] == '-')
      usage();
    else
      program = argv[i];
  }
  if (!program)
    usage();
  if (cosim)
    return nk_cosim_check(program, order_seed, max_steps);

  nk_model_t *m = nk_model_create();
  m->opt.fractional_lmul = fractional;
  m->opt.ordered = ordered;
  if (ordered) {
    m->opt.sc_repeat = NK_SC_REPEAT_RANDOM;
    m->random_state = order_seed;
    nk_bankemu_init(order_seed);
  }
  FILE *trace = log_path ? fopen(log_path, "w") : NULL;
  m->log = stderr;

  /* load and release the harts */
  uint64_t entry;
  if (nk_elf_load(m, program, &entry))
    return 2;
  m->tohost_valid = nk_elf_symbol(program, "tohost", &m->tohost_addr);
  if (!m->tohost_valid) {
    fprintf(stderr, "nk_iss: %s has no tohost symbol\n", program);
    return 2;
  }
  uint64_t main_addr = 0;
  if (log_vector && !nk_elf_symbol(program, "main", &main_addr)) {
    fprintf(stderr, "nk_iss: %s has no main symbol for --log-vector\n", program);
    return 2;
  }
  static vector_view_t views[NK_HARTS];
  nk_bus_error_from_elf(m, program);
  for (int t = 0; t < NK_HARTS; t++)
    m->boot_addr[t] = entry;
  if (nk_elf_config(m, program) < 0 || !m->fetch_en)
    nk_cfg_write(m, FETCH_EN_OFFSET, 1);

  /* run every enabled hart one instruction per round */
  uint64_t steps = 0;
  uint64_t round = 0;
  int status = 3;
  while (steps < max_steps) {
    int ran = 0;
    for (int t = 0; t < NK_HARTS && !m->tohost_written; t++) {
      nk_hart_t *h = &m->hart[t];
      nk_commit_t c;
      if (!h->enabled || h->halted)
        continue;
      if (nk_hart_take_pending_interrupt(m, t, &c)) {
        if (trace)
          nk_commit_print(trace, &c);
        ran = 1;
      }
      if (h->wfi)
        continue;
      if (ordered && nk_bankemu_must_wait(m, t)) {
        ran = 1;
        continue;
      }
      if (log_vector && !views[t].armed && h->pc == main_addr) {
        views[t].armed = 1;
        vector_snapshot(&views[t], h);
      }
      nk_hart_step(m, t, &c);
      if (trace)
        nk_commit_print(trace, &c);
      if (trace && views[t].armed)
        vector_log(trace, t, h, &views[t]);
      if (ordered)
        nk_bankemu_collect(m, round);
      steps++;
      ran = 1;
    }
    if (ordered)
      nk_bankemu_perform(m, round);
    round++;
    if (m->tohost_written)
      break;
    nk_model_tick(m, 1);
    if (!ran && !skip_to_timer(m)) {
      int waiting = 0;
      for (int t = 0; t < NK_HARTS; t++)
        if (m->hart[t].enabled && !m->hart[t].halted && m->hart[t].wfi &&
            !(nk_irq_pending(m, t) & m->hart[t].mie))
          waiting++;
      if (waiting) {
        fprintf(stderr, "nk_iss: every hart waits for an interrupt that never comes\n");
        status = 4;
        break;
      }
    }
  }

  /* the banks finish what is in flight, then both images must agree */
  if (ordered) {
    for (int k = 0; k < 64 && !nk_bankemu_idle(); k++)
      nk_bankemu_perform(m, round + (uint64_t)k);
    int differences = nk_bankemu_compare(m);
    if (differences || !nk_bankemu_idle()) {
      fprintf(stderr, "nk_iss: %d tile memory words differ from the bank image\n", differences);
      m->mismatches++;
    }
  }

  if (m->tohost_written) {
    uint64_t code = m->tohost_value >> 1;
    status = code == 0 ? 0 : 1;
    printf("nk_iss: %s after %llu instructions, tohost 0x%llx\n", code == 0 ? "PASS" : "FAIL",
           (unsigned long long)steps, (unsigned long long)m->tohost_value);
  } else if (status == 3) {
    printf("nk_iss: no result after %llu instructions\n", (unsigned long long)steps);
  }
  if (m->mismatches) {
    printf("nk_iss: %llu mismatches in ordered mode\n", (unsigned long long)m->mismatches);
    status = 1;
  }
  if (trace)
    fclose(trace);
  nk_model_destroy(m);
  return status;
}
