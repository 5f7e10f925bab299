/* ==========================================================================
 * dram_share.c : four harts on four rows share DRAM blocks
 * ========================================================================== */
#include "nk_test.h"

/* one hart on every row, so that every port of nk_axi carries traffic */
NK_CONFIG(NK_CR_BARRIER_MASK(0), 0x8421);
NK_CONFIG(NK_CR_FETCH_EN, 0x8421);

#define ROUNDS 4
#define BLOCKS 4
#define SHARERS 4

/* Each hart owns a 16-byte slice of every shared block and one whole block
   that it writes with a vector store. */
static volatile uint64_t shared[BLOCKS][8] __attribute__((aligned(64)));
static volatile uint64_t vector_block[SHARERS][8] __attribute__((aligned(64)));

static uint64_t slice_value(unsigned sharer, unsigned round, unsigned block)
{
  return 0x0101010101010101ull * (sharer + 1) ^ ((uint64_t)round << 40) ^ ((uint64_t)block << 20) ^
         0x8000000000000011ull;
}

/* ---------------------------------------------------------------- one round of writes */
static void write_round(unsigned sharer, unsigned round)
{
  for (unsigned b = 0; b < BLOCKS; b++) {
    volatile uint64_t *slice = &shared[b][2 * sharer];
    uint64_t value = slice_value(sharer, round, b);
    volatile uint8_t *bytes = (volatile uint8_t *)&slice[1];

    slice[0] = value;
    /* the second word of the slice is written in narrow pieces */
    bytes[0] = (uint8_t)value;
    bytes[1] = (uint8_t)(value >> 8);
    *(volatile uint16_t *)&bytes[2] = (uint16_t)(value >> 16);
    *(volatile uint32_t *)&bytes[4] = (uint32_t)(value >> 32);
  }

  uint64_t base = slice_value(sharer, round, 7);
  __asm__ volatile("vsetivli zero, 8, e64, m1, tu, mu\n"
                   "vid.v v2\n"
                   "vadd.vx v2, v2, %0\n"
                   "vse64.v v2, (%1)"
                   :
                   : "r"(base), "r"(vector_block[sharer])
                   : "memory");
}

/* ---------------------------------------------------------------- one round of reads */
static int check_round(unsigned sharer, unsigned round)
{
  for (unsigned b = 0; b < BLOCKS; b++) {
    for (unsigned other = 0; other < SHARERS; other++) {
      uint64_t expect = slice_value(other, round, b);
      if (shared[b][2 * other] != expect || shared[b][2 * other + 1] != expect)
        return 1;
    }
  }

  unsigned next = (sharer + 1) % SHARERS;
  uint64_t first, sum;
  __asm__ volatile("vsetivli zero, 8, e64, m1, tu, mu\n"
                   "vle64.v v4, (%2)\n"
                   "vmv.x.s %0, v4\n"
                   "vmv.v.i v6, 0\n"
                   "vredsum.vs v6, v4, v6\n"
                   "vmv.x.s %1, v6"
                   : "=&r"(first), "=&r"(sum)
                   : "r"(vector_block[next])
                   : "memory");
  uint64_t base = slice_value(next, round, 7);
  if (first != base || sum != 8 * base + 28)
    return 2;
  return 0;
}

int main(unsigned hart)
{
  unsigned sharer = hart / 5;

  __asm__ volatile("vsetvli t0, x0, e64, m8, tu, mu\n"
                   "vmv.v.i v0, 0\n"
                   "vmv.v.i v8, 0" ::
                       : "t0");

  for (unsigned round = 0; round < ROUNDS; round++) {
    write_round(sharer, round);
    nk_barrier(0);
    int result = check_round(sharer, round);
    if (result)
      return result + 2 * (int)round;
    nk_barrier(0);
  }
  return 0;
}
