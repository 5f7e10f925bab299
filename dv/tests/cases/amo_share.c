/* ==========================================================================
 * amo_share.c : sixteen harts share counters through AMOs and LR/SC
 * ========================================================================== */
#include "nk_test.h"

NK_CONFIG(NK_CR_BARRIER_MASK(0), 0xffff);
NK_CONFIG(NK_CR_FETCH_EN, 0xffff);

#define ROUNDS_AMO  40
#define ROUNDS_LRSC 20

static volatile uint64_t *counter_amo(void) { return nk_tile_mem(5, 0x100); }
static volatile uint64_t *counter_lrsc(void) { return nk_tile_mem(10, 0x100); }
static volatile uint64_t *per_hart(unsigned hart) { return nk_tile_mem(hart, 0x180); }

static void lrsc_increment(volatile uint64_t *word)
{
  uint64_t value, failed;

  do {
    __asm__ volatile("lr.d %0, (%2)\n"
                     "addi %0, %0, 1\n"
                     "sc.d %1, %0, (%2)"
                     : "=&r"(value), "=&r"(failed)
                     : "r"(word)
                     : "memory");
  } while (failed);
}

int main(unsigned hart)
{
  volatile uint64_t *mine = per_hart(hart);

  /* ---------------------------------------------------------------- hart 0 clears, all meet */
  if (hart == 0) {
    *counter_amo() = 0;
    *counter_lrsc() = 0;
  }
  *mine = 0;
  nk_barrier(0);

  /* ---------------------------------------------------------------- contended updates */
  for (int i = 0; i < ROUNDS_AMO; i++) {
    __asm__ volatile("amoadd.d zero, %0, (%1)" ::"r"(1ull), "r"(counter_amo()) : "memory");
    *mine += 1;
  }
  for (int i = 0; i < ROUNDS_LRSC; i++)
    lrsc_increment(counter_lrsc());

  nk_barrier(0);

  /* ---------------------------------------------------------------- every hart checks the totals */
  NK_CHECK(*counter_amo() == NK_TILES * ROUNDS_AMO, 1);
  NK_CHECK(*counter_lrsc() == NK_TILES * ROUNDS_LRSC, 2);
  uint64_t sum = 0;
  for (unsigned t = 0; t < NK_TILES; t++)
    sum += *per_hart(t);
  NK_CHECK(sum == NK_TILES * ROUNDS_AMO, 3);

  nk_barrier(0);
  return 0;
}
