/* ==========================================================================
 * nk_cover.c : corner-case events seen in the traces
 * ========================================================================== */
#include <string.h>

#include "nk_model.h"

/* ---------------------------------------------------------------- state */
static uint64_t lrsc_races;
static uint64_t indexed_resumes;

static int      lr_open[NK_HARTS];
static uint64_t lr_word[NK_HARTS];
static int      lr_raced[NK_HARTS];

static int      resume_armed[NK_HARTS];
static uint64_t resume_pc[NK_HARTS];

static uint64_t vector_retired[NK_HARTS];
static uint64_t vector_cycle[NK_HARTS];

void nk_cover_clear(void)
{
  lrsc_races = 0;
  indexed_resumes = 0;
  memset(lr_open, 0, sizeof lr_open);
  memset(lr_raced, 0, sizeof lr_raced);
  memset(resume_armed, 0, sizeof resume_armed);
  memset(vector_retired, 0, sizeof vector_retired);
  memset(vector_cycle, 0, sizeof vector_cycle);
}

/* ---------------------------------------------------------------- LR/SC across partitions */
/* An LR of hart h stays open at its word until h's next SC there. Any LR,
   SC or write to that word by a hart of another partition in between marks
   the pair as raced, and the SC that closes it is counted. */
void nk_cover_bank(nk_model_t *m, int hart, int is_hart, int op, uint64_t word, unsigned mask)
{
  int writes = mask != 0 || op == NK_MOP_SC || op >= NK_MOP_AMOSWAP;

  if (!is_hart || hart < 0 || hart >= NK_HARTS)
    return;
  for (int other = 0; other < NK_HARTS; other++) {
    if (other == hart || !lr_open[other] || lr_word[other] != word)
      continue;
    if (m->tile_part[other] != m->tile_part[hart] && (op == NK_MOP_LR || writes))
      lr_raced[other] = 1;
  }
  if (op == NK_MOP_LR) {
    lr_open[hart] = 1;
    lr_word[hart] = word;
    lr_raced[hart] = 0;
  } else if (op == NK_MOP_SC && lr_open[hart] && lr_word[hart] == word) {
    if (lr_raced[hart])
      lrsc_races++;
    lr_open[hart] = 0;
  }
}

/* ---------------------------------------------------------------- retirements */
static int is_vector(uint32_t insn)
{
  uint32_t opcode = insn & 0x7f;
  uint32_t width = (insn >> 12) & 7;
  if (opcode == 0x57)
    return (insn >> 12 & 7) != 7;
  return (opcode == 0x07 || opcode == 0x27) && (width == 0 || width >= 5);
}

static int is_indexed_store(uint32_t insn)
{
  uint32_t width = (insn >> 12) & 7;
  uint32_t mop = (insn >> 26) & 3;
  return (insn & 0x7f) == 0x27 && (width == 0 || width >= 5) && (mop & 1);
}

/* An indexed store that traps with vstart above zero arms its PC, and its
   next retirement without a trap is the resumed access. */
void nk_cover_retire(nk_model_t *m, int hart, uint64_t pc, uint32_t insn, int trap,
                     uint64_t cycle)
{
  if (hart < 0 || hart >= NK_HARTS)
    return;
  if (is_vector(insn) && !trap) {
    vector_retired[hart]++;
    vector_cycle[hart] = cycle;
  }
  if (!is_indexed_store(insn))
    return;
  if (trap) {
    if (m->hart[hart].vstart != 0) {
      resume_armed[hart] = 1;
      resume_pc[hart] = pc;
    }
  } else if (resume_armed[hart] && resume_pc[hart] == pc) {
    indexed_resumes++;
    resume_armed[hart] = 0;
  }
}

/* ---------------------------------------------------------------- readout */
long long nk_dpi_cover_vector_retired(int hart)
{
  return hart >= 0 && hart < NK_HARTS ? (long long)vector_retired[hart] : 0;
}

long long nk_dpi_cover_vector_cycle(int hart)
{
  return hart >= 0 && hart < NK_HARTS ? (long long)vector_cycle[hart] : 0;
}

long long nk_dpi_cover_lrsc_races(void) { return (long long)lrsc_races; }
long long nk_dpi_cover_indexed_resumes(void) { return (long long)indexed_resumes; }
