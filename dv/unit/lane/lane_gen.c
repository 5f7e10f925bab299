/* ==========================================================================
 * lane_gen.c : lane testbench programs, checks and DPI entry points
 * ========================================================================== */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "svdpi.h"
#include "lane_ref.h"
#include "nk_lhm_patterns.h"

/* ---------------------------------------------------------------- item kinds */
enum { IT_END = 0, IT_LSW, IT_ALU, IT_MAC, IT_XL, IT_CHECK, IT_MAP, IT_RESET, IT_PERF_BEGIN,
       IT_PERF_END, IT_TEST, IT_COPY, IT_TEST_CLOCK, IT_FENCE, IT_WAIT, IT_BUSY };
enum { TST_PASS = 0, TST_FAIL = 1, TST_ABORTED = 2 };
enum { PORT_ALU = 0, PORT_MAC = 1, PORT_XL = 2, PORT_LS = 3 };

typedef struct {
  int kind;
  uint32_t uop[5];
  uint64_t data[4];
  uint8_t be[4];
  int addr;
  uint64_t rmask, wmask;
  int map[4];
  uint64_t *snapshot;
  int *writers;
  int op, sew;
} item_t;

typedef struct {
  int tag, sat, has_data;
  uint64_t data;
  int id;
} expect_t;

#define MAX_ITEMS 200000
#define MAX_EXPECT 4096
#define MAX_PATTERNS 4096

/* One test on the test bus: the pattern words in word-code order (CTRL, A,
 * B, C, D, E0, E1, F), which of them are sent, the slot, IDLE_CYCLES and the
 * answer the lane must give. abort_after sends ABORT that many cycles after
 * the ARM; reset_after resets the array that many cycles after it instead.
 * stuck_push holds the result pushes of the lane's ALU and MAC at 0, as its
 * nk_lane_test receives them, while the test runs. */
typedef struct {
  uint64_t word[8];
  int sent, slot, idle, expect, abort_after, reset_after, stuck_push, answered;
} pattern_t;

static item_t *items;
static int n_items, next_item, check_item;
static int last_writer[64];
static expect_t expect[4][MAX_EXPECT];
static int exp_head[4], exp_tail[4];
static long passed, failed;
static long test_passed, test_failed;
static int tests_passed, tests_failed, test_open;
static int reported_fails;
static uint64_t rng;
static int tag_counter;
static char test_name[64] = "";
static pattern_t patterns[MAX_PATTERNS];
static int n_patterns;

/* Defined with the DPI entry points, so it shares their C linkage. */
#ifdef __cplusplus
extern "C" {
#endif
static void fail_note(const char *what);
#ifdef __cplusplus
}
#endif

/* ==========================================================================
 * Random numbers on named seeds
 * ========================================================================== */

static uint64_t next_random(void) {
  uint64_t z = (rng += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static int rand_below(int n) { return (int)(next_random() % (uint64_t)n); }

static void seed_from_name(const char *name) {
  uint64_t h = 0xcbf29ce484222325ull;
  while (*name) {
    h = (h ^ (uint8_t)*name++) * 0x100000001b3ull;
  }
  rng = h;
}

static uint64_t ones_w(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

/* Corner values of an element: zero, one, all ones, the signed extremes and
 * their neighbours, and alternating bits. */
static uint64_t corner_elem(int width) {
  uint64_t top = 1ull << (width - 1);
  switch (rand_below(10)) {
    case 0: return 0;
    case 1: return 1;
    case 2: return ones_w(width);
    case 3: return top;
    case 4: return top - 1;
    case 5: return top + 1;
    case 6: return (top - 2) & ones_w(width);
    case 7: return 0x5555555555555555ull & ones_w(width);
    case 8: return 0xaaaaaaaaaaaaaaaaull & ones_w(width);
    default: return 2;
  }
}

static uint64_t random_word(void) {
  int width = 8 << rand_below(4), k;
  uint64_t w = next_random();
  if (rand_below(2)) {
    for (k = 0; k < 64 / width; k++) {
      if (rand_below(2)) {
        uint64_t m = ones_w(width) << (k * width);
        w = (w & ~m) | ((corner_elem(width) << (k * width)) & m);
      }
    }
  }
  return w;
}

/* ==========================================================================
 * Program construction
 * ========================================================================== */

static item_t *new_item(int kind) {
  item_t *it;
  if (n_items < MAX_ITEMS && items[n_items].snapshot) {
    free(items[n_items].snapshot);
    free(items[n_items].writers);
  }
  if (n_items >= MAX_ITEMS) {
    fprintf(stderr, "lane_gen: program too long\n");
    exit(2);
  }
  it = &items[n_items++];
  memset(it, 0, sizeof(*it));
  it->kind = kind;
  return it;
}

static void set_field(uint32_t *bits, int lsb, int width, uint64_t value) {
  int i;
  for (i = 0; i < width; i++) {
    int pos = lsb + i;
    uint32_t bit = (uint32_t)((value >> i) & 1);
    bits[pos / 32] = (bits[pos / 32] & ~(1u << (pos % 32))) | (bit << (pos % 32));
  }
}

static void push_expect(int port, int tag, int sat, int has_data, uint64_t data) {
  expect_t *e = &expect[port][exp_tail[port] % MAX_EXPECT];
  e->tag = tag;
  e->sat = sat;
  e->has_data = has_data;
  e->data = data;
  e->id = n_items - 1;
  exp_tail[port]++;
}

static void note_writer(uint64_t wmask) {
  int addr;
  for (addr = 0; addr < 64; addr++) {
    if ((wmask >> addr) & 1) {
      last_writer[addr] = n_items - 1;
    }
  }
}

static void emit_write(int addr, const uint64_t data[4], const uint8_t be[4]) {
  item_t *it = new_item(IT_LSW);
  memcpy(it->data, data, sizeof(it->data));
  memcpy(it->be, be, sizeof(it->be));
  it->addr = addr;
  it->wmask = 1ull << addr;
  note_writer(it->wmask);
  ref_write(addr, data, be);
}

static void fill_all(void) {
  int addr, lane;
  uint64_t data[4];
  uint8_t be[4] = {0xff, 0xff, 0xff, 0xff};
  for (addr = 0; addr < 64; addr++) {
    for (lane = 0; lane < 4; lane++) {
      data[lane] = random_word();
    }
    emit_write(addr, data, be);
  }
}

/* The model runs ahead of the simulation, so a check keeps its own copy of
 * the expected VRF. */
static void emit_check(void) {
  item_t *it = new_item(IT_CHECK);
  int lane, addr;
  it->snapshot = (uint64_t *)malloc(4 * 64 * sizeof(uint64_t));
  it->writers = (int *)malloc(64 * sizeof(int));
  memcpy(it->writers, last_writer, sizeof(last_writer));
  for (lane = 0; lane < 4; lane++) {
    for (addr = 0; addr < 64; addr++) {
      it->snapshot[lane * 64 + addr] = ref_word(lane, addr);
    }
  }
}

/* ALU and MAC micro-operations share one format. */
static void emit_lane(int port, lane_uop_t *u, uint64_t rmask, uint64_t wmask) {
  item_t *it = new_item(port == PORT_ALU ? IT_ALU : IT_MAC);
  int sat;
  u->tag = tag_counter++ & 3;
  set_field(it->uop, 0, 64, u->scalar);
  set_field(it->uop, 64, 7, (uint64_t)u->op);
  set_field(it->uop, 71, 2, (uint64_t)u->sew);
  set_field(it->uop, 73, 2, (uint64_t)u->vxrm);
  set_field(it->uop, 75, 2, (uint64_t)u->tag);
  set_field(it->uop, 77, 6, (uint64_t)u->vd);
  set_field(it->uop, 83, 6, (uint64_t)u->vs1);
  set_field(it->uop, 89, 6, (uint64_t)u->vs2);
  set_field(it->uop, 95, 1, (uint64_t)u->ascalar);
  set_field(it->uop, 96, 1, (uint64_t)u->vm);
  set_field(it->uop, 97, 3, (uint64_t)u->part);
  set_field(it->uop, 100, 1, (uint64_t)u->first);
  set_field(it->uop, 101, 1, (uint64_t)u->last);
  set_field(it->uop, 102, 7, (uint64_t)u->midx);
  set_field(it->uop, 109, 9, (uint64_t)u->vstart);
  set_field(it->uop, 118, 10, (uint64_t)u->vl);
  if (!u->vm) {
    rmask |= 3;
  }
  it->rmask = rmask;
  it->wmask = wmask;
  it->op = u->op;
  it->sew = u->sew;
  note_writer(wmask);
  sat = (port == PORT_ALU) ? ref_alu(u) : ref_mac(u);
  push_expect(port, u->tag, sat, 0, 0);
}

static void emit_xl(xl_uop_t *u, uint64_t rmask, uint64_t wmask) {
  item_t *it = new_item(IT_XL);
  uint64_t result;
  u->tag = tag_counter++ & 3;
  set_field(it->uop, 0, 64, u->scalar);
  set_field(it->uop, 64, 5, (uint64_t)u->op);
  set_field(it->uop, 69, 2, (uint64_t)u->sew);
  set_field(it->uop, 71, 2, (uint64_t)u->sew_to);
  set_field(it->uop, 73, 2, (uint64_t)u->tag);
  set_field(it->uop, 75, 6, (uint64_t)u->vd);
  set_field(it->uop, 81, 6, (uint64_t)u->vs1);
  set_field(it->uop, 87, 6, (uint64_t)u->vs2);
  set_field(it->uop, 93, 1, (uint64_t)u->s1v);
  set_field(it->uop, 94, 1, (uint64_t)u->s2v);
  set_field(it->uop, 95, 1, (uint64_t)u->vm);
  set_field(it->uop, 96, 1, (uint64_t)u->first);
  set_field(it->uop, 97, 5, (uint64_t)u->shift);
  set_field(it->uop, 102, 1, (uint64_t)u->ins);
  set_field(it->uop, 103, 5, (uint64_t)u->ins_pos);
  set_field(it->uop, 108, 7, (uint64_t)u->midx);
  set_field(it->uop, 115, 9, (uint64_t)u->vstart);
  set_field(it->uop, 124, 10, (uint64_t)u->vl);
  set_field(it->uop, 134, 1, (uint64_t)u->mask);
  set_field(it->uop, 135, 1, (uint64_t)u->mask_to);
  if (!u->vm) {
    rmask |= 3;
  }
  it->rmask = rmask;
  it->wmask = wmask;
  it->op = u->op;
  it->sew = u->sew;
  note_writer(wmask);
  ref_xl(u, &result);
  push_expect(PORT_XL, u->tag, 0, u->op == XL_MVXS || u->op == XL_CPOP || u->op == XL_FIRST,
              result);
}

/* ---------------------------------------------------------------- random fields */
static int source_word(void) { return 2 + rand_below(30); }
static int dest_word(void) { return 32 + rand_below(32); }

static void random_body(int *vstart, int *vl) {
  switch (rand_below(4)) {
    case 0:
      *vl = rand_below(513);
      *vstart = rand_below(*vl + 1);
      break;
    case 1:
      *vl = 512;
      *vstart = rand_below(64);
      break;
    default:
      *vl = 512;
      *vstart = 0;
      break;
  }
  if (*vstart > 511) {
    *vstart = 511;
  }
}

static void random_lane_uop(lane_uop_t *u, int op, int sew, int n) {
  memset(u, 0, sizeof(*u));
  u->op = op;
  u->sew = sew;
  u->vxrm = rand_below(4);
  u->vd = dest_word();
  u->vs1 = source_word();
  u->vs2 = source_word();
  u->ascalar = rand_below(4) == 0;
  u->scalar = rand_below(2) ? next_random() : corner_elem(64);
  u->vm = rand_below(3) != 0;
  u->midx = n * rand_below(128 / n);
  random_body(&u->vstart, &u->vl);
}

static uint64_t bit_of(int addr) { return 1ull << (addr & 63); }

/* Zve64x makes vmulh, vmulhu, vmulhsu and vsmul at SEW 64 illegal, so
 * nk_vseq never issues them and the lane computes no high half of a 64-bit
 * product. A MAC draw of one of them becomes vmul there. */
static int issued_mac_op(int op, int sew) {
  if (sew == SEW64 && (op == MAC_MULH || op == MAC_MULHU || op == MAC_MULHSU || op == MAC_SMUL)) {
    return MAC_MUL;
  }
  return op;
}

/* ==========================================================================
 * Tests
 * ========================================================================== */

static const int alu_single_ops[] = {
    ALU_ADD, ALU_SUB, ALU_RSUB, ALU_ADC, ALU_SBC, ALU_AND, ALU_OR, ALU_XOR, ALU_SLL, ALU_SRL,
    ALU_SRA, ALU_MINU, ALU_MIN, ALU_MAXU, ALU_MAX, ALU_MERGE, ALU_MV, ALU_ID, ALU_SADDU,
    ALU_SADD, ALU_SSUBU, ALU_SSUB, ALU_AADDU, ALU_AADD, ALU_ASUBU, ALU_ASUB, ALU_SSRL, ALU_SSRA};

static void gen_single(int op, int sew) {
  lane_uop_t u;
  random_lane_uop(&u, op, sew, 8 >> sew);
  if (op == ALU_ADC || op == ALU_SBC || op == ALU_MERGE) {
    u.vm = 0;
  }
  emit_lane(PORT_ALU, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
}

static void test_alu(void) {
  int sew, i, rep, vxrm;
  for (sew = 0; sew < 4; sew++) {
    for (i = 0; i < (int)(sizeof(alu_single_ops) / sizeof(alu_single_ops[0])); i++) {
      fill_all();
      for (rep = 0; rep < 12; rep++) {
        gen_single(alu_single_ops[i], sew);
      }
      emit_check();
    }
  }
  /* Fixed-point operations in every rounding mode. */
  for (vxrm = 0; vxrm < 4; vxrm++) {
    for (sew = 0; sew < 4; sew++) {
      fill_all();
      for (rep = 0; rep < 24; rep++) {
        lane_uop_t u;
        static const int fx[] = {ALU_AADDU, ALU_AADD, ALU_ASUBU, ALU_ASUB, ALU_SSRL, ALU_SSRA};
        random_lane_uop(&u, fx[rand_below(6)], sew, 8 >> sew);
        u.vxrm = vxrm;
        emit_lane(PORT_ALU, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
      }
      emit_check();
    }
  }
}

static void test_alu_wide(void) {
  int sew, rep, batch;
  for (batch = 0; batch < 24; batch++) {
    fill_all();
    for (rep = 0; rep < 24; rep++) {
      lane_uop_t u;
      int kind = rand_below(3);
      sew = rand_below(3);
      if (kind == 0) {
        random_lane_uop(&u, ALU_WADDU + rand_below(8), sew, 4 >> sew);
        u.part = rand_below(2);
        emit_lane(PORT_ALU, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
      } else if (kind == 1) {
        int f_log = 1 + rand_below(3);
        sew = f_log + rand_below(4 - f_log);
        random_lane_uop(&u, (rand_below(2) ? ALU_SEXT2 : ALU_ZEXT2) + f_log - 1, sew, 8 >> sew);
        u.part = rand_below(1 << f_log);
        emit_lane(PORT_ALU, &u, bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
      } else {
        /* A narrowing word is two micro-operations, back to back. */
        static const int nops[] = {ALU_NSRL, ALU_NSRA, ALU_NCLIPU, ALU_NCLIP};
        int n = 4 >> sew, base, vs2, vd;
        random_lane_uop(&u, nops[rand_below(4)], sew, 8 >> sew);
        base = u.midx;
        vd = u.vd;
        vs2 = 2 + 2 * rand_below(15);
        u.vs2 = vs2;
        u.first = 1;
        u.last = 0;
        u.part = 0;
        emit_lane(PORT_ALU, &u, bit_of(u.vs1) | bit_of(vs2), 0);
        u.vs2 = vs2 + 1;
        u.midx = base + n;
        u.first = 0;
        u.last = 1;
        u.part = 1;
        u.vd = vd;
        emit_lane(PORT_ALU, &u, bit_of(u.vs1) | bit_of(vs2 + 1) | bit_of(vd), bit_of(vd));
      }
    }
    emit_check();
  }
}

static void test_mask(void) {
  int batch, rep, g;
  static const int cmp[] = {ALU_SEQ, ALU_SNE, ALU_SLTU, ALU_SLT, ALU_SLEU,
                            ALU_SLE, ALU_SGTU, ALU_SGT, ALU_MADC, ALU_MSBC};
  for (batch = 0; batch < 32; batch++) {
    fill_all();
    for (rep = 0; rep < 6; rep++) {
      int sew = rand_below(4), n = 8 >> sew, words = 1 + rand_below(16);
      int op = cmp[rand_below(10)], vd = dest_word() & ~1, vs1 = source_word() & ~15;
      int vs2 = source_word() & ~15, ascalar = rand_below(3) == 0, vm = rand_below(2);
      int vstart, vl;
      uint64_t scalar = corner_elem(64);
      random_body(&vstart, &vl);
      for (g = 0; g < words; g++) {
        lane_uop_t u;
        int midx = g * n;
        memset(&u, 0, sizeof(u));
        u.op = op;
        u.sew = sew;
        u.vd = vd + (midx >> 6);
        u.vs1 = (vs1 + g) & 63;
        u.vs2 = (vs2 + g) & 63;
        u.ascalar = ascalar;
        u.scalar = scalar;
        u.vm = vm;
        u.midx = midx;
        u.vstart = vstart;
        u.vl = vl;
        u.first = (g == 0) || ((midx & 63) == 0);
        u.last = (g == words - 1) || (((midx + n) & 63) == 0);
        emit_lane(PORT_ALU, &u, bit_of(u.vs1) | bit_of(u.vs2) | (u.first ? bit_of(u.vd) : 0),
                  u.last ? bit_of(u.vd) : 0);
      }
    }
    for (rep = 0; rep < 8; rep++) {
      lane_uop_t u;
      random_lane_uop(&u, ALU_MAND + rand_below(8), 0, 64);
      u.vm = 1;
      u.ascalar = 0;
      u.midx = 64 * rand_below(2);
      emit_lane(PORT_ALU, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
    }
    emit_check();
  }
}

static void test_reduction(void) {
  int batch, rep, g;
  for (batch = 0; batch < 24; batch++) {
    fill_all();
    for (rep = 0; rep < 4; rep++) {
      int op = ALU_REDSUM + rand_below(10);
      int wide = (op >= ALU_WREDSUMU);
      int sew = wide ? rand_below(3) : rand_below(4);
      int n = wide ? (4 >> sew) : (8 >> sew);
      int words = 1 + rand_below(8), vs2 = source_word() & ~7, vs1 = source_word();
      int vm = rand_below(2), vstart, vl, vd = dest_word();
      xl_uop_t x;
      vl = 1 + rand_below(512);
      vstart = 0;
      for (g = 0; g < (wide ? 2 * words : words); g++) {
        lane_uop_t u;
        memset(&u, 0, sizeof(u));
        u.op = op;
        u.sew = sew;
        u.vs1 = vs1;
        u.vs2 = (vs2 + (wide ? g / 2 : g)) & 63;
        u.part = wide ? (g & 1) : 0;
        u.vm = vm;
        u.midx = g * n;
        u.vstart = vstart;
        u.vl = vl;
        u.first = (g == 0);
        u.last = (g == (wide ? 2 * words : words) - 1);
        emit_lane(PORT_ALU, &u, bit_of(u.vs2) | (u.first ? bit_of(vs1) : 0), 0);
      }
      memset(&x, 0, sizeof(x));
      x.op = XL_REDSUM + ((op >= ALU_WREDSUMU) ? 0 : op - ALU_REDSUM);
      x.sew = wide ? sew + 1 : sew;
      x.vd = vd;
      x.vm = 1;
      x.vl = 512;
      emit_xl(&x, bit_of(vd), bit_of(vd));
    }
    emit_check();
  }
}

/* Words of one repeated element: divisor zero, divisor minus one, and the
 * most negative dividend, the cases RVV 1.0 defines specially. */
static void fill_div_corners(int sew) {
  static const int addrs[] = {2, 3, 4, 5};
  int width = 8 << sew, i, lane, k;
  uint64_t element[4], data[4];
  uint8_t be[4] = {0xff, 0xff, 0xff, 0xff};
  element[0] = 0;
  element[1] = ones_w(width);
  element[2] = 1ull << (width - 1);
  element[3] = 1;
  for (i = 0; i < 4; i++) {
    for (lane = 0; lane < 4; lane++) {
      data[lane] = 0;
      for (k = 0; k < 64 / width; k++) {
        data[lane] |= element[i] << (k * width);
      }
    }
    emit_write(addrs[i], data, be);
  }
}

static void test_div(void) {
  int sew, rep, batch, divisor, op;
  for (sew = 0; sew < 4; sew++) {
    fill_all();
    fill_div_corners(sew);
    for (op = ALU_DIVU; op <= ALU_REM; op++) {
      for (divisor = 2; divisor <= 5; divisor++) {
        lane_uop_t u;
        random_lane_uop(&u, op, sew, 8 >> sew);
        u.vs2 = 4;
        u.vs1 = divisor;
        u.ascalar = 0;
        emit_lane(PORT_ALU, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
      }
    }
    emit_check();
  }
  for (batch = 0; batch < 8; batch++) {
    for (sew = 0; sew < 4; sew++) {
      fill_all();
      for (rep = 0; rep < 8; rep++) {
        gen_single(ALU_DIVU + rand_below(4), sew);
      }
      emit_check();
    }
  }
}

static void test_mac(void) {
  int sew, rep, batch, vxrm;
  for (batch = 0; batch < 12; batch++) {
    for (sew = 0; sew < 4; sew++) {
      fill_all();
      for (rep = 0; rep < 16; rep++) {
        lane_uop_t u;
        int op = issued_mac_op(rand_below(16), sew);
        int wide = (op >= MAC_WMULU && op <= MAC_WMACCUS);
        if (wide && sew == 3) {
          op = MAC_MACC;
          wide = 0;
        }
        random_lane_uop(&u, op, sew, 8 >> sew);
        if (wide) {
          u.vd &= ~1;
          emit_lane(PORT_MAC, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd) | bit_of(u.vd | 1),
                    bit_of(u.vd) | bit_of(u.vd | 1));
        } else {
          emit_lane(PORT_MAC, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
        }
      }
      emit_check();
    }
  }
  for (vxrm = 0; vxrm < 4; vxrm++) {
    for (sew = 0; sew < 3; sew++) {
      fill_all();
      for (rep = 0; rep < 16; rep++) {
        lane_uop_t u;
        random_lane_uop(&u, MAC_SMUL, sew, 8 >> sew);
        u.vxrm = vxrm;
        emit_lane(PORT_MAC, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
      }
      emit_check();
    }
  }
}

/* ALU, MAC, cross-lane and VRF write traffic at once, so that the units
 * meet on the banks. */
static void test_mixed(void) {
  int batch, rep, lane;
  for (batch = 0; batch < 16; batch++) {
    fill_all();
    for (rep = 0; rep < 64; rep++) {
      lane_uop_t u;
      int sew = rand_below(4), kind = rand_below(8);
      if (kind == 0) {
        uint64_t data[4];
        uint8_t be[4];
        for (lane = 0; lane < 4; lane++) {
          data[lane] = random_word();
          be[lane] = (uint8_t)(rand_below(2) ? 0xff : next_random());
        }
        emit_write(dest_word(), data, be);
      } else if (kind == 1) {
        xl_uop_t x;
        memset(&x, 0, sizeof(x));
        x.op = XL_SLIDE;
        x.sew = sew;
        x.vm = 1;
        x.vl = 512;
        x.vs1 = source_word();
        x.vs2 = source_word();
        x.vd = dest_word();
        x.s1v = 1;
        x.s2v = 1;
        x.shift = rand_below(32 >> sew);
        x.midx = (8 >> sew) * rand_below(16);
        emit_xl(&x, bit_of(x.vs1) | bit_of(x.vs2) | bit_of(x.vd), bit_of(x.vd));
      } else if (kind < 5) {
        gen_single(alu_single_ops[rand_below(28)], sew);
      } else {
        int op = rand_below(8);
        random_lane_uop(&u, issued_mac_op(op == 7 ? MAC_SMUL : op, sew), sew, 8 >> sew);
        emit_lane(PORT_MAC, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
      }
    }
    emit_check();
  }
}

static void test_xlane(void) {
  int batch, rep, g;
  for (batch = 0; batch < 32; batch++) {
    fill_all();
    for (rep = 0; rep < 10; rep++) {
      xl_uop_t x;
      int kind = rand_below(6), sew = rand_below(4), elems = 32 >> sew;
      memset(&x, 0, sizeof(x));
      x.sew = sew;
      x.vm = rand_below(2);
      random_body(&x.vstart, &x.vl);
      if (kind == 0) {
        x.op = XL_SLIDE;
        x.vs1 = source_word();
        x.vs2 = source_word();
        x.vd = dest_word();
        x.s1v = rand_below(4) != 0;
        x.s2v = rand_below(4) != 0;
        x.shift = rand_below(elems);
        x.ins = rand_below(3) == 0;
        x.ins_pos = rand_below(elems);
        x.scalar = corner_elem(64);
        x.midx = (8 >> sew) * rand_below(16);
        emit_xl(&x, bit_of(x.vs1) | bit_of(x.vs2) | bit_of(x.vd), bit_of(x.vd));
      } else if (kind == 1) {
        x.op = XL_RESHUF;
        x.sew_to = rand_below(4);
        x.mask = rand_below(4) == 0;
        x.mask_to = rand_below(4) == 0;
        x.vs1 = source_word();
        x.vd = dest_word();
        emit_xl(&x, bit_of(x.vs1), bit_of(x.vd));
      } else if (kind == 2) {
        x.op = XL_MVXS;
        x.vs2 = source_word();
        emit_xl(&x, bit_of(x.vs2), 0);
      } else if (kind == 3) {
        x.op = rand_below(2) ? XL_CPOP : XL_FIRST;
        x.vs2 = source_word() & ~1;
        x.vstart = 0;
        emit_xl(&x, bit_of(x.vs2) | bit_of(x.vs2 | 1), 0);
      } else if (kind == 4) {
        x.op = XL_MSBF + rand_below(3);
        x.vs2 = source_word() & ~1;
        x.vd = dest_word() & ~1;
        x.vstart = 0;
        emit_xl(&x, bit_of(x.vs2) | bit_of(x.vs2 | 1) | bit_of(x.vd) | bit_of(x.vd | 1),
                bit_of(x.vd) | bit_of(x.vd | 1));
      } else {
        int words = 1 + rand_below(16), vd = dest_word() & ~15, vs2 = source_word() & ~1;
        x.vstart = 0;
        for (g = 0; g < words; g++) {
          x.op = XL_IOTA;
          x.first = (g == 0);
          x.vs2 = vs2;
          x.vd = vd + g;
          x.midx = g * (8 >> sew);
          emit_xl(&x, bit_of(vs2) | bit_of(vs2 | 1) | bit_of(x.vd), bit_of(x.vd));
        }
      }
    }
    emit_check();
  }
}

static void test_ls_merge(void) {
  int batch, rep, lane;
  for (batch = 0; batch < 8; batch++) {
    fill_all();
    for (rep = 0; rep < 64; rep++) {
      uint64_t data[4];
      uint8_t be[4];
      int addr = rand_below(4) == 0 ? 40 : rand_below(64);
      for (lane = 0; lane < 4; lane++) {
        data[lane] = next_random();
        be[lane] = (uint8_t)(rand_below(3) == 0 ? 0xff : next_random());
      }
      emit_write(addr, data, be);
    }
    emit_check();
  }
}

static void emit_map(const int map[4]) {
  item_t *it = new_item(IT_MAP);
  memcpy(it->map, map, sizeof(it->map));
  ref_set_map(map);
}

static void test_spare(void) {
  int fenced, addr, rep;
  for (fenced = 0; fenced < 4; fenced++) {
    int map[4] = {0, 1, 2, 3};
    fill_all();
    for (addr = 0; addr < 64; addr++) {
      xl_uop_t x;
      memset(&x, 0, sizeof(x));
      x.op = XL_COPY;
      x.vd = addr;
      x.scalar = (uint64_t)fenced | (4ull << 4);
      emit_xl(&x, bit_of(addr), bit_of(addr));
    }
    map[fenced] = 4;
    emit_map(map);
    emit_check();
    for (rep = 0; rep < 32; rep++) {
      gen_single(alu_single_ops[rand_below(28)], rand_below(4));
    }
    emit_check();
    map[fenced] = fenced;
    emit_map(map);
  }
}

static void test_reset(void) {
  int batch, rep;
  for (batch = 0; batch < 4; batch++) {
    fill_all();
    for (rep = 0; rep < 24; rep++) {
      gen_single(alu_single_ops[rand_below(28)], rand_below(4));
    }
    /* Reset in the middle of traffic: everything issued is abandoned, and
     * the words it may have written are refilled before the next check. */
    new_item(IT_RESET);
    ref_reset();
    fill_all();
    for (rep = 0; rep < 16; rep++) {
      gen_single(alu_single_ops[rand_below(28)], rand_below(4));
    }
    emit_check();
  }
}

/* vwmacc.vx at SEW 16: eight source words per tap into sixteen accumulator
 * words, taps back to back on the same accumulators. */
static void test_wmacc_rate(void) {
  int tap, g;
  fill_all();
  emit_check();
  new_item(IT_PERF_BEGIN);
  for (tap = 0; tap < 16; tap++) {
    for (g = 0; g < 8; g++) {
      lane_uop_t u;
      memset(&u, 0, sizeof(u));
      u.op = MAC_WMACC;
      u.sew = SEW16;
      u.vs2 = 16 + g;
      u.vd = 32 + 2 * g;
      u.ascalar = 1;
      u.scalar = corner_elem(16);
      u.vm = 1;
      u.midx = 4 * g;
      u.vl = 512;
      emit_lane(PORT_MAC, &u, bit_of(u.vs2) | bit_of(u.vd) | bit_of(u.vd | 1),
                bit_of(u.vd) | bit_of(u.vd | 1));
    }
  }
  new_item(IT_PERF_END);
  emit_check();
}

/* ==========================================================================
 * Lane health monitor tests
 * ========================================================================== */

static const int alu_cmp_ops[] = {ALU_SEQ, ALU_SNE,  ALU_SLTU, ALU_SLT,  ALU_SLEU,
                                  ALU_SLE, ALU_SGTU, ALU_SGT,  ALU_MADC, ALU_MSBC};
static const int alu_narrow_ops[] = {ALU_NSRL, ALU_NSRA, ALU_NCLIPU, ALU_NCLIP};

/* Control word fields of the pattern format; nk_lhm reads only HAS_*. */
static uint64_t pattern_ctrl(int mac, int op, int sew, int vxrm, int part, int mask) {
  return (uint64_t)op | ((uint64_t)mac << 7) | ((uint64_t)sew << 8) | ((uint64_t)vxrm << 10) |
         ((uint64_t)part << 18) | ((uint64_t)(mask & 0xff) << 24);
}

/* Elements of a pattern's word at the width that its position word counts:
 * twice SEW for widening add and subtract, narrowing and widening
 * reductions, one bit for mask logical operations, SEW otherwise. */
static int element_count(uint64_t ctrl) {
  int mac = (int)((ctrl >> 7) & 1), op = (int)(ctrl & 0x7f), sew = (int)((ctrl >> 8) & 3);
  int widened = !mac && ((op >= ALU_WADDU && op <= ALU_WSUBW) || op == ALU_NSRL ||
                         op == ALU_NSRA || op == ALU_NCLIPU || op == ALU_NCLIP ||
                         op == ALU_WREDSUMU || op == ALU_WREDSUM);
  if (!mac && op >= ALU_MAND && op <= ALU_MXNOR) {
    return 64;
  }
  return 8 >> (sew + widened);
}

/* A position word for one word of a micro-operation as nk_vseq issues it:
 * a lane, a mask index at a word boundary (the last window of the mask
 * register included), a body and the element enables that follow from the
 * body, vm and the mask field. A negative at draws the mask index. */
static uint64_t position_at(uint64_t ctrl, int at) {
  int mac = (int)((ctrl >> 7) & 1), op = (int)(ctrl & 0x7f);
  int mask_logic = !mac && op >= ALU_MAND && op <= ALU_MXNOR;
  int v0_data = !mac && (op == ALU_ADC || op == ALU_SBC || op == ALU_MADC || op == ALU_MSBC ||
                         op == ALU_MERGE);
  int slots = element_count(ctrl);
  int lane = rand_below(4), vm = rand_below(2), low, high, k, body = 0, enables;
  int midx = slots * rand_below(128 / slots);
  if (at >= 0) {
    midx = at;
  }
  /* Mask logical instructions are always unmasked. */
  if (mask_logic) {
    vm = 1;
  }
  if (rand_below(3) == 0) {
    low = 0;
    high = 64;
  } else {
    low = rand_below(slots + 1);
    high = low + rand_below((rand_below(2) ? 64 : slots) - low + 1);
  }
  for (k = 0; k < 8; k++) {
    if (k >= low && k < high) {
      body |= 1 << k;
    }
  }
  enables = (vm || v0_data) ? body : body & (int)((ctrl >> 24) & 0xff);
  return (uint64_t)enables | ((uint64_t)vm << 8) | ((uint64_t)midx << 9) |
         ((uint64_t)lane << 16) | ((uint64_t)low << 18) | ((uint64_t)high << 25);
}

static uint64_t random_position(uint64_t ctrl) { return position_at(ctrl, -1); }

/* Completes a pattern from its control word and operands: a position word
 * at random, the expected words and flag from the model, and the HAS
 * fields of the operands that are not zero (and, at random, of some that
 * are). */
static void finish_pattern_at(pattern_t *p, uint64_t ctrl, uint64_t operand[4], int at) {
  uint64_t result[2], position = 0;
  int k, sat, mac = (int)((ctrl >> 7) & 1), op = (int)(ctrl & 0x7f);
  int wide = mac && op >= MAC_WMULU && op <= MAC_WMACCUS;
  for (k = 0; k < 4; k++) {
    if (rand_below(5) == 0) {
      operand[k] = 0;
    }
  }
  if (at >= 0) {
    position = position_at(ctrl, at);
    ctrl |= 1ull << 21;
  } else if (rand_below(2)) {
    position = random_position(ctrl);
    ctrl |= 1ull << 21;
  }
  sat = ref_test_at(ctrl, position, operand, result);
  memset(p, 0, sizeof(*p));
  p->sent = 1 | (1 << 5);
  if ((ctrl >> 21) & 1) {
    p->word[7] = position;
    p->sent |= 1 << 7;
  }
  for (k = 0; k < 4; k++) {
    p->word[1 + k] = operand[k];
    if (operand[k] != 0 || rand_below(2)) {
      ctrl |= 1ull << (12 + k);
      p->sent |= 1 << (1 + k);
    }
  }
  if (wide) {
    ctrl |= 1ull << 16;
    p->sent |= 1 << 6;
  }
  ctrl |= (uint64_t)sat << 17;
  p->word[0] = ctrl;
  p->word[5] = result[0];
  p->word[6] = wide ? result[1] : 0;
}

static void finish_pattern(pattern_t *p, uint64_t ctrl, uint64_t operand[4]) {
  finish_pattern_at(p, ctrl, operand, -1);
}

static void random_pattern(pattern_t *p, int mac) {
  uint64_t operand[4];
  int k, op, sew = rand_below(4), part = 0, vxrm = rand_below(4), kind = rand_below(7);
  for (k = 0; k < 4; k++) {
    operand[k] = random_word();
  }
  if (mac) {
    op = rand_below(16);
    if (op >= MAC_WMULU && op <= MAC_WMACCUS && sew == SEW64) {
      sew = rand_below(3);
    }
    /* nk_vseq issues no vmulh or vsmul at SEW 64. */
    if ((op == MAC_MULH || op == MAC_MULHU || op == MAC_MULHSU || op == MAC_SMUL) && sew == SEW64) {
      sew = SEW32;
    }
  } else if (kind == 0) {
    op = ALU_WADDU + rand_below(8);
    sew = rand_below(3);
    part = rand_below(2);
  } else if (kind == 1) {
    int f_log = 1 + rand_below(3);
    sew = f_log + rand_below(4 - f_log);
    op = (rand_below(2) ? ALU_SEXT2 : ALU_ZEXT2) + f_log - 1;
    part = rand_below(1 << f_log);
  } else if (kind == 2) {
    op = alu_narrow_ops[rand_below(4)];
    sew = rand_below(3);
    part = rand_below(2);
  } else if (kind == 3) {
    op = alu_cmp_ops[rand_below(10)];
  } else if (kind == 4) {
    op = ALU_MAND + rand_below(8);
  } else if (kind == 5) {
    op = ALU_REDSUM + rand_below(10);
    if (op >= ALU_WREDSUMU) {
      sew = rand_below(3);
      part = rand_below(2);
    }
  } else {
    op = alu_single_ops[rand_below(28)];
  }
  finish_pattern(p, pattern_ctrl(mac, op, sew, vxrm, part, (int)next_random()), operand);
}

/* A pattern whose expected saturation flag is set. */
static void saturating_pattern(pattern_t *p) {
  static const int ops[] = {ALU_SADDU, ALU_SADD, ALU_SSUBU, ALU_SSUB, ALU_NCLIPU, ALU_NCLIP};
  static const uint64_t most_negative[4] = {0x8080808080808080ull, 0x8000800080008000ull,
                                            0x8000000080000000ull, 0x8000000000000000ull};
  int tries;
  for (tries = 0; tries < 1000; tries++) {
    uint64_t operand[4];
    int k, mac = rand_below(3) == 0, sew = rand_below(3), which = rand_below(6), part;
    int op = mac ? MAC_SMUL : ops[which];
    for (k = 0; k < 4; k++) {
      operand[k] = random_word();
    }
    if (mac) {
      /* The product of two most negative elements overflows. */
      operand[0] = operand[1] = most_negative[sew];
    }
    part = rand_below(2);
    if (op != ALU_NCLIPU && op != ALU_NCLIP) {
      part = 0;
    }
    finish_pattern(p, pattern_ctrl(mac, op, sew, rand_below(4), part, 0), operand);
    if ((p->word[0] >> 17) & 1) {
      return;
    }
  }
  fprintf(stderr, "lane_gen: no saturating pattern found\n");
  failed++;
}

static void emit_test(const pattern_t *p) {
  item_t *it;
  if (n_patterns >= MAX_PATTERNS) {
    fprintf(stderr, "lane_gen: too many patterns\n");
    exit(2);
  }
  patterns[n_patterns] = *p;
  it = new_item(IT_TEST);
  it->addr = n_patterns++;
}

/* Wrong expected values: one bit of E0 or E1, or the saturation flag. */
static void corrupt(pattern_t *p) {
  int which = rand_below(3), bit = rand_below(64);
  if (which == 0 || (which == 1 && !((p->word[0] >> 16) & 1))) {
    p->word[5] ^= 1ull << bit;
  } else if (which == 1) {
    p->word[6] ^= 1ull << bit;
  } else {
    p->word[0] ^= 1ull << 17;
  }
  p->expect = TST_FAIL;
}

static void emit_test_clock(int half_period) {
  item_t *it = new_item(IT_TEST_CLOCK);
  it->addr = half_period;
}

static void emit_copy(int from, int to) {
  item_t *it = new_item(IT_COPY);
  it->addr = from | (to << 3);
  ref_copy(from, to);
}

static void random_traffic(int count) {
  int rep;
  for (rep = 0; rep < count; rep++) {
    if (rand_below(2)) {
      gen_single(alu_single_ops[rand_below(28)], rand_below(4));
    } else {
      lane_uop_t u;
      int sew = rand_below(4);
      random_lane_uop(&u, issued_mac_op(rand_below(8), sew), sew, 8 >> sew);
      emit_lane(PORT_MAC, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
    }
  }
}

/* Patterns on an idle array, on every slot, spare included: each passes
 * with its expected values and fails with a corrupted copy of them. A
 * divide is answered FAIL without running, and an ARM that cannot start is
 * withdrawn with ABORT. The VRF is checked untouched. */
static void test_lhm_idle(void) {
  int slot, rep;
  pattern_t p;
  fill_all();
  for (slot = 0; slot < 5; slot++) {
    emit_test_clock(3 + slot % 3);
    for (rep = 0; rep < 48; rep++) {
      random_pattern(&p, rep & 1);
      p.slot = slot;
      p.idle = rand_below(6);
      emit_test(&p);
      if ((rep & 3) == 0) {
        corrupt(&p);
        emit_test(&p);
      }
    }
    random_pattern(&p, 0);
    p.word[0] = (p.word[0] & ~0xffull) | (uint64_t)(ALU_DIVU + rand_below(4));
    p.slot = slot;
    p.expect = TST_FAIL;
    emit_test(&p);
    random_pattern(&p, 1);
    p.slot = slot;
    p.idle = 255;
    p.abort_after = 20;
    p.expect = TST_ABORTED;
    emit_test(&p);
  }
  emit_check();
}

/* Tests armed while ALU and MAC traffic runs: each starts in a gap, the
 * operations that meet it wait and then complete as the model says. */
static void test_lhm_traffic(void) {
  static const int halves[] = {3, 4, 5, 4};
  int batch, rep;
  pattern_t p;
  for (batch = 0; batch < 16; batch++) {
    emit_test_clock(halves[batch & 3]);
    fill_all();
    for (rep = 0; rep < 64; rep++) {
      random_traffic(1);
      if ((rep & 3) == 0) {
        random_pattern(&p, rand_below(2));
        p.slot = rand_below(5);
        p.idle = rand_below(4);
        if (rand_below(6) == 0) {
          corrupt(&p);
        }
        emit_test(&p);
      }
    }
    emit_check();
  }
}

/* SEW-64 multiplies take four passes; tests with no idle requirement are
 * armed among them and may start only between words. */
static void test_lhm_sew64(void) {
  static const int ops[] = {MAC_MUL, MAC_MACC, MAC_NMSAC, MAC_MADD, MAC_NMSUB};
  int batch, rep;
  pattern_t p;
  for (batch = 0; batch < 8; batch++) {
    emit_test_clock(batch & 1 ? 3 : 5);
    fill_all();
    for (rep = 0; rep < 48; rep++) {
      lane_uop_t u;
      random_lane_uop(&u, ops[rand_below(5)], SEW64, 1);
      emit_lane(PORT_MAC, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
      if ((rep & 1) == 0) {
        do {
          random_pattern(&p, 1);
        } while (((p.word[0] >> 8) & 3) != SEW64);
        p.slot = rand_below(4);
        p.idle = 0;
        emit_test(&p);
      }
    }
    emit_check();
  }
}

/* Saturating patterns, alone and among operations that do not saturate:
 * no done and no vxsat comes from a test. */
static void test_lhm_sat(void) {
  int batch, rep;
  pattern_t p;
  for (batch = 0; batch < 8; batch++) {
    fill_all();
    for (rep = 0; rep < 24; rep++) {
      saturating_pattern(&p);
      p.slot = rand_below(5);
      p.idle = rand_below(3);
      emit_test(&p);
      if (batch & 1) {
        gen_single(rand_below(2) ? ALU_ADD : ALU_XOR, rand_below(4));
      }
    }
    emit_check();
  }
}

/* A reset while a test runs on the test clock: the selector returns to
 * clk_i with the reset, and the next operations and tests run normally. */
static void test_lhm_reset(void) {
  int batch;
  pattern_t p;
  for (batch = 0; batch < 4; batch++) {
    emit_test_clock(3 + batch % 3);
    fill_all();
    random_pattern(&p, batch & 1);
    p.slot = batch;
    p.reset_after = 3 + 2 * batch;
    emit_test(&p);
    ref_reset();
    fill_all();
    random_traffic(16);
    random_pattern(&p, batch & 1);
    p.slot = batch;
    emit_test(&p);
    emit_check();
  }
}

/* A lane map request through nk_xlane_spare while earlier micro-operations
 * are still in flight. The items emitted between fence_begin and fence_end
 * are issued after the request is raised, as instructions that nk_vseq had
 * already accepted, and the copy and the new map follow all of them. */
static int fence_index, fence_first, fence_copy, fence_from, fence_to;
static int fence_map[4];

static void fence_begin(int copy, int from, int to, const int map[4]) {
  item_t *it = new_item(IT_FENCE);
  it->addr = from | (to << 3) | (copy << 6);
  memcpy(it->map, map, sizeof(it->map));
  fence_index = n_items - 1;
  fence_first = n_items;
  fence_copy = copy;
  fence_from = from;
  fence_to = to;
  memcpy(fence_map, map, sizeof(fence_map));
}

static void fence_end(void) {
  items[fence_index].addr |= (n_items - fence_first) << 16;
  if (fence_copy) {
    ref_copy(fence_from, fence_to);
  }
  ref_set_map(fence_map);
}

/* With reset_after set, a reset withdraws the request that many cycles
 * after it is raised. */
static void emit_fence(int copy, int from, int to, const int map[4], int reset_after) {
  fence_begin(copy, from, to, map);
  if (reset_after) {
    items[fence_index].addr |= reset_after << 8;
    ref_reset();
    return;
  }
  fence_end();
}

/* A stall of the issuing side, during which the lanes may fall idle. */
static void emit_wait(int cycles) {
  item_t *it = new_item(IT_WAIT);
  it->addr = cycles;
}

/* MAC micro-operations each reading the word the one before wrote. */
static void mac_chain(int count) {
  int rep, prev = dest_word();
  for (rep = 0; rep < count; rep++) {
    lane_uop_t u;
    int sew = rand_below(4);
    random_lane_uop(&u, issued_mac_op(rand_below(8), sew), sew, 8 >> sew);
    u.vs2 = prev;
    if (u.vd == prev) {
      u.vd = 32 + ((prev + 1) & 31);
    }
    emit_lane(PORT_MAC, &u, bit_of(u.vs1) | bit_of(u.vs2) | bit_of(u.vd), bit_of(u.vd));
    prev = u.vd;
  }
}

/* Fences in the middle of traffic and of a MAC chain: each active slot in
 * turn moves to the spare and back, with lane tests armed on the spare and
 * the fenced slot. A map change without a copy and a reset in the middle of
 * a fence follow. Every word is checked after each step. */
static void test_lane_fence(void) {
  int from, rep;
  pattern_t p;
  int identity[4] = {0, 1, 2, 3};
  for (from = 0; from < 4; from++) {
    int map[4] = {0, 1, 2, 3};
    fill_all();
    random_traffic(12);
    mac_chain(10);
    if (from & 1) {
      random_pattern(&p, rand_below(2));
      p.slot = 4;
      p.idle = 0;
      emit_test(&p);
    }
    map[from] = 4;
    fence_begin(1, from, 4, map);
    random_traffic(6);
    emit_wait(24);
    mac_chain(6);
    fence_end();
    random_traffic(16);
    emit_check();
    mac_chain(8);
    random_pattern(&p, rand_below(2));
    p.slot = from;
    p.idle = rand_below(3);
    emit_test(&p);
    fence_begin(1, 4, from, identity);
    emit_wait(16);
    mac_chain(4);
    fence_end();
    emit_check();
  }

  /* A map change with no copy moves the contents the logical lanes see. */
  for (rep = 0; rep < 4; rep++) {
    int map[4] = {0, 1, 2, 3};
    fill_all();
    random_traffic(8);
    map[rep] = 4;
    emit_fence(0, 0, 0, map, 0);
    fill_all();
    random_traffic(8);
    emit_check();
    emit_fence(0, 0, 0, identity, 0);
    emit_check();
  }

  /* A reset while a fence waits, copies or switches returns the map to
   * the identity. */
  for (rep = 0; rep < 6; rep++) {
    int map[4] = {0, 1, 2, 3};
    fill_all();
    random_traffic(8);
    map[rep & 3] = 4;
    emit_fence(1, rep & 3, 4, map, 2 + 14 * rep);
    fill_all();
    random_traffic(8);
    emit_check();
  }
}

/* Whether nk_vseq issues the unit, operation, element width and part of a
 * control word. */
static int issued(uint64_t ctrl) {
  int op = (int)(ctrl & 0x7f), sew = (int)((ctrl >> 8) & 3), part = (int)((ctrl >> 18) & 7);
  if ((ctrl >> 7) & 1) {
    if (op == MAC_MUL || (op >= MAC_MACC && op <= MAC_NMSUB)) {
      return part == 0;
    }
    return op <= MAC_SMUL && part == 0 && sew != SEW64;
  }
  if (op <= ALU_SGT || (op >= ALU_SADDU && op <= ALU_SSRA) || (op >= ALU_MAND && op <= ALU_MXNOR) ||
      (op >= ALU_REDSUM && op <= ALU_REDMAX)) {
    return part == 0;
  }
  if ((op >= ALU_WADDU && op <= ALU_WSUBW) || op == ALU_NSRL || op == ALU_NSRA || op == ALU_NCLIPU ||
      op == ALU_NCLIP || op == ALU_WREDSUMU || op == ALU_WREDSUM) {
    return part <= 1 && sew != SEW64;
  }
  if (op == ALU_ZEXT2 || op == ALU_SEXT2) {
    return part <= 1 && sew >= SEW16;
  }
  if (op == ALU_ZEXT4 || op == ALU_SEXT4) {
    return part <= 3 && sew >= SEW32;
  }
  if (op == ALU_ZEXT8 || op == ALU_SEXT8) {
    return sew == SEW64;
  }
  return 0;
}

/* A pattern of the image must name an operation that nk_vseq issues and a
 * position word that nk_lane_issue could form. Bit 0 of windows is set by
 * a pattern at the last v0 window of a register, bit 1 by one at the second
 * word of a mask logical operation. */
static void check_image_pattern(int index, uint64_t ctrl, uint64_t position, int *windows) {
  int n = element_count(ctrl), midx = (int)((position >> 9) & 0x7f);
  int en = (int)(position & 0xff), low = (int)((position >> 18) & 0x7f);
  int high = (int)((position >> 25) & 0x7f), body = 0, k;
  if (!issued(ctrl)) {
    fprintf(stderr, "lane_gen: pattern %d names an operation that nk_vseq never issues\n", index);
    failed++;
  }
  if (!((ctrl >> 21) & 1)) {
    return;
  }
  for (k = 0; k < 8; k++) {
    if (k >= low && k < high) {
      body |= 1 << k;
    }
  }
  if (midx % n != 0 || midx + n > 128 || (en & ~body) != 0 || (position >> 32) != 0 || low > 64 ||
      high > 64) {
    fprintf(stderr, "lane_gen: pattern %d has position word %016llx, which no micro-operation has\n",
            index, (unsigned long long)position);
    failed++;
  }
  if (n < 64 && midx + n == 128) {
    *windows |= 1;
  }
  if (n == 64 && midx == 64) {
    *windows |= 2;
  }
}

/* Every pattern of the committed repository image on every slot: each
 * passes as stored, and a copy with one expected bit flipped fails. The
 * operands that a seeded pattern leaves out are sent as nk_lhm generates
 * them, each the next xorshift step from the seed's start word. */
static void test_lhm_image(void) {
  int index, at = 0, k, windows = 0;
  pattern_t p;
  fill_all();
  for (index = 0; index < NK_LHM_PAT_COUNT; index++) {
    uint64_t ctrl = nk_lhm_patterns[at++];
    uint64_t seed = ctrl >> 48;
    uint64_t value = (seed << 48) | ((seed ^ 0x9e37) << 32) | ((~seed & 0xffff) << 16) |
                     (seed ^ 0x79b9);
    memset(&p, 0, sizeof(p));
    p.word[0] = ctrl;
    p.sent = 1;
    for (k = 0; k < 4; k++) {
      value ^= value << 13;
      value ^= value >> 7;
      value ^= value << 17;
      if ((ctrl >> (12 + k)) & 1) {
        p.word[1 + k] = nk_lhm_patterns[at++];
        p.sent |= 1 << (1 + k);
      } else if (seed != 0) {
        p.word[1 + k] = value;
        p.sent |= 1 << (1 + k);
      }
    }
    p.word[5] = nk_lhm_patterns[at++];
    p.sent |= 1 << 5;
    if ((ctrl >> 16) & 1) {
      p.word[6] = nk_lhm_patterns[at++];
      p.sent |= 1 << 6;
    }
    if ((ctrl >> 21) & 1) {
      p.word[7] = nk_lhm_patterns[at++];
      p.sent |= 1 << 7;
    }
    check_image_pattern(index, ctrl, p.word[7], &windows);
    p.slot = index % 5;
    p.idle = rand_below(3);
    p.expect = TST_PASS;
    emit_test(&p);
    if (index % 4 == 0) {
      corrupt(&p);
      emit_test(&p);
    }
  }
  if (at != NK_LHM_PAT_WORDS) {
    fprintf(stderr, "lane_gen: the image holds %d words, its patterns %d\n", NK_LHM_PAT_WORDS, at);
    failed++;
  }
  if ((windows & 1) == 0) {
    fprintf(stderr, "lane_gen: no pattern of the image tests the last v0 window of a register\n");
    failed++;
  }
  if ((windows & 2) == 0) {
    fprintf(stderr, "lane_gen: no pattern of the image tests the second word of a mask logical operation\n");
    failed++;
  }
  emit_check();
}

/* Patterns at the mask indices where a word's v0 window and compare bits
 * end the mask register (MIDX 128 - n, n elements of the word at the width
 * its position word counts), at the second word of a mask logical
 * operation (MIDX 64) and at the first word, for every kind of element
 * width: each passes, and a copy with one expected bit flipped fails. */
static void test_lhm_position(void) {
  static const int alu_ops[] = {ALU_SEQ,   ALU_SNE,   ALU_SLTU,  ALU_SLT,    ALU_SLEU,  ALU_SLE,
                                ALU_SGTU,  ALU_SGT,   ALU_MADC,  ALU_MSBC,   ALU_ID,    ALU_MERGE,
                                ALU_ADC,   ALU_SBC,   ALU_ADD,   ALU_SSRL,   ALU_WADDU, ALU_WSUB,
                                ALU_WADDW, ALU_NSRL,  ALU_NCLIP, ALU_NCLIPU, ALU_REDSUM, ALU_REDMAX,
                                ALU_WREDSUMU, ALU_WREDSUM, ALU_ZEXT2, ALU_SEXT4, ALU_MAND, ALU_MXNOR};
  static const int mac_ops[] = {MAC_MUL, MAC_MACC, MAC_MULH, MAC_WMACC, MAC_WMULSU, MAC_SMUL};
  int i, sew, part, place, k, count = 0;
  pattern_t p;
  fill_all();
  for (i = 0; i < (int)(sizeof(alu_ops) / sizeof(alu_ops[0])) + (int)(sizeof(mac_ops) / sizeof(mac_ops[0]));
       i++) {
    int mac = i >= (int)(sizeof(alu_ops) / sizeof(alu_ops[0]));
    int op = mac ? mac_ops[i - (int)(sizeof(alu_ops) / sizeof(alu_ops[0]))] : alu_ops[i];
    for (sew = SEW8; sew <= SEW64; sew++) {
      for (part = 0; part < 8; part++) {
        uint64_t ctrl = pattern_ctrl(mac, op, sew, rand_below(4), part, (int)next_random());
        int n;
        if (!issued(ctrl) || (part > 1 && op != ALU_SEXT4)) {
          continue;
        }
        n = element_count(ctrl);
        for (place = 0; place < 3; place++) {
          uint64_t operand[4];
          int at = place == 0 ? 128 - n : place == 1 ? 0 : n * rand_below(128 / n);
          if (n == 64 && place == 0) {
            at = 64;
          }
          for (k = 0; k < 4; k++) {
            operand[k] = random_word();
          }
          finish_pattern_at(&p, ctrl, operand, at);
          p.slot = rand_below(5);
          p.idle = rand_below(3);
          p.expect = TST_PASS;
          emit_test(&p);
          if (place == 0) {
            corrupt(&p);
            emit_test(&p);
          }
          count++;
        }
      }
    }
  }
  if (count == 0) {
    fprintf(stderr, "lane_gen: no position pattern was formed\n");
    failed++;
  }
  emit_check();
}

/* vec_busy_i raised for length cycles, delay cycles from now, while the
 * next items go on. */
static void emit_busy(int delay, int length) {
  item_t *it = new_item(IT_BUSY);
  it->addr = delay | (length << 16);
}

/* Tests met by vector work that nk_vseq holds: a test yields to it and is
 * tried again, so every answer is still the pattern's own. Work that
 * covers the ARM and the ABORT keeps the test from starting at all, and
 * the spare, which nothing is mapped to, ignores it. */
static void test_lhm_yield(void) {
  int rep;
  pattern_t p;
  fill_all();
  for (rep = 0; rep < 160; rep++) {
    emit_test_clock(3 + rep % 3);
    random_pattern(&p, rep & 1);
    p.slot = rep % 5;
    p.idle = rand_below(3);
    if (rep % 6 == 5) {
      corrupt(&p);
    }
    if (rep % 8 == 7 && p.slot != 4) {
      p.abort_after = 24;
      p.expect = TST_ABORTED;
      emit_test(&p);
      emit_busy(0, 120);
    } else {
      emit_test(&p);
      emit_busy(rand_below(24), 1 + rand_below(12));
    }
    if (rand_below(2)) {
      random_traffic(2);
    }
  }
  emit_check();
}

/* Tests whose unit never pushes its result, on every slot at three test
 * clocks, ALU and MAC patterns alike and some met by vector work: each
 * answers FAIL within the limit of 64 cycles, and the next test on the
 * slot, with its push intact, passes. The VRF is checked untouched. */
static void test_lhm_stuck_push(void) {
  int rep;
  pattern_t p;
  fill_all();
  for (rep = 0; rep < 60; rep++) {
    emit_test_clock(3 + rep % 3);
    random_pattern(&p, rep & 1);
    p.slot = (rep / 2) % 5;
    p.idle = rand_below(3);
    p.stuck_push = 1;
    p.expect = TST_FAIL;
    emit_test(&p);
    if (rep % 4 == 3 && p.slot != 4) {
      emit_busy(rand_below(24), 1 + rand_below(12));
    }
    random_pattern(&p, rand_below(2));
    p.slot = (rep / 2) % 5;
    p.idle = rand_below(3);
    emit_test(&p);
    if (rand_below(2)) {
      random_traffic(2);
    }
  }
  emit_check();
}

/* Whole-slice copy from each active slot to the spare and back, with the
 * map moved each time. Every word of the copied slice is checked. */
static void test_lane_copy(void) {
  int from;
  for (from = 0; from < 4; from++) {
    int map[4] = {0, 1, 2, 3};
    fill_all();
    emit_copy(from, 4);
    map[from] = 4;
    emit_map(map);
    emit_check();
    random_traffic(24);
    emit_check();
    emit_copy(4, from);
    map[from] = from;
    emit_map(map);
    emit_check();
  }
}

/* ==========================================================================
 * DPI entry points
 * ========================================================================== */

/* Verilator compiles this file as C++, so the entry points keep C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  void (*build)(void);
} test_t;

static const test_t tests[] = {
    {"lane_alu", test_alu},         {"lane_alu_wide", test_alu_wide},
    {"lane_mask", test_mask},       {"lane_reduction", test_reduction},
    {"lane_div", test_div},         {"lane_mac", test_mac},
    {"lane_mixed", test_mixed},     {"lane_xlane", test_xlane},
    {"lane_ls_merge", test_ls_merge}, {"lane_spare", test_spare},
    {"lane_reset", test_reset},     {"lane_wmacc_rate", test_wmacc_rate},
    {"lane_lhm_idle", test_lhm_idle}, {"lane_lhm_traffic", test_lhm_traffic},
    {"lane_lhm_sew64", test_lhm_sew64}, {"lane_lhm_sat", test_lhm_sat},
    {"lane_lhm_reset", test_lhm_reset}, {"lane_copy", test_lane_copy},
    {"lane_fence", test_lane_fence},     {"lane_lhm_image", test_lhm_image},
    {"lane_lhm_yield", test_lhm_yield}, {"lane_lhm_position", test_lhm_position},
    {"lane_lhm_stuck_push", test_lhm_stuck_push},
};

/* A test passes when every one of its checks passed. */
static void close_test(void) {
  int index;
  char msg[200];
  if (!test_open) {
    return;
  }
  /* Every ARM gets exactly one answer, unless a reset took it. */
  for (index = 0; index < n_patterns; index++) {
    if (!patterns[index].answered && !patterns[index].reset_after) {
      snprintf(msg, sizeof(msg), "test %d got no answer", index);
      fail_note(msg);
    }
  }
  printf("%s: %ld checks passed, %ld checks failed\n", test_name, passed - test_passed,
         failed - test_failed);
  if (failed != test_failed || passed == test_passed) {
    tests_failed++;
  } else {
    tests_passed++;
  }
  test_open = 0;
}

int lt_start(const char *name) {
  int i;
  close_test();
  test_open = 1;
  test_passed = passed;
  test_failed = failed;
  if (!items) {
    items = (item_t *)calloc(MAX_ITEMS, sizeof(item_t));
  }
  n_items = 0;
  next_item = 0;
  n_patterns = 0;
  for (i = 0; i < 4; i++) {
    exp_head[i] = exp_tail[i] = 0;
  }
  snprintf(test_name, sizeof(test_name), "%s", name);
  seed_from_name(name);
  ref_reset();
  for (i = 0; i < (int)(sizeof(tests) / sizeof(tests[0])); i++) {
    if (strcmp(tests[i].name, name) == 0) {
      tests[i].build();
      new_item(IT_END);
      return 1;
    }
  }
  fprintf(stderr, "lane_gen: unknown test %s\n", name);
  failed++;
  return 0;
}

int lt_next(int *kind, svBitVecVal *uop, svBitVecVal *data, svBitVecVal *be, int *addr,
            long long *rmask, long long *wmask, int *map) {
  const item_t *it;
  int i;
  if (next_item >= n_items) {
    *kind = IT_END;
    return 0;
  }
  it = &items[next_item++];
  *kind = it->kind;
  if (it->kind == IT_CHECK) {
    check_item = next_item - 1;
  }
  for (i = 0; i < 5; i++) {
    uop[i] = it->uop[i];
  }
  for (i = 0; i < 4; i++) {
    data[2 * i] = (uint32_t)it->data[i];
    data[2 * i + 1] = (uint32_t)(it->data[i] >> 32);
  }
  be[0] = (uint32_t)it->be[0] | ((uint32_t)it->be[1] << 8) | ((uint32_t)it->be[2] << 16) |
          ((uint32_t)it->be[3] << 24);
  *addr = it->addr;
  *rmask = (long long)it->rmask;
  *wmask = (long long)it->wmask;
  *map = it->map[0] | (it->map[1] << 3) | (it->map[2] << 6) | (it->map[3] << 9);
  return next_item - 1;
}

static void fail_note(const char *what) {
  failed++;
  if (reported_fails++ < 20) {
    fprintf(stderr, "FAIL %s: %s\n", test_name, what);
  }
}

void lt_done(int port, int tag, int sat, long long data) {
  char msg[200];
  expect_t *e;
  if (exp_head[port] == exp_tail[port]) {
    snprintf(msg, sizeof(msg), "unexpected done on port %d", port);
    fail_note(msg);
    return;
  }
  e = &expect[port][exp_head[port] % MAX_EXPECT];
  exp_head[port]++;
  if (e->tag != tag || e->sat != sat || (e->has_data && e->data != (uint64_t)data)) {
    snprintf(msg, sizeof(msg),
             "item %d port %d: tag %d sat %d data %016llx, expected tag %d sat %d data %016llx",
             e->id, port, tag, sat, (unsigned long long)data, e->tag, e->sat,
             (unsigned long long)e->data);
    fail_note(msg);
  } else {
    passed++;
  }
}

/* Drops the expected dones of items before item first, which a reset abandoned. */
void lt_flush(int first) {
  int port;
  for (port = 0; port < 4; port++) {
    while (exp_head[port] != exp_tail[port] &&
           expect[port][exp_head[port] % MAX_EXPECT].id < first) {
      exp_head[port]++;
    }
  }
}

int lt_pending(int port) { return exp_tail[port] - exp_head[port]; }

void lt_compare(int addr, const svBitVecVal *data) {
  int lane;
  char msg[200];
  for (lane = 0; lane < 4; lane++) {
    uint64_t seen = (uint64_t)data[2 * lane] | ((uint64_t)data[2 * lane + 1] << 32);
    uint64_t want = items[check_item].snapshot[lane * 64 + (addr & 63)];
    if (seen != want) {
      const item_t *w = &items[items[check_item].writers[addr & 63]];
      snprintf(msg, sizeof(msg),
               "word %d lane %d: %016llx, expected %016llx, written by item %d (kind %d op %d "
               "sew %d)",
               addr, lane, (unsigned long long)seen, (unsigned long long)want,
               items[check_item].writers[addr & 63], w->kind, w->op, w->sew);
      fail_note(msg);
    } else {
      passed++;
    }
  }
}

void lt_fail(const char *what) { fail_note(what); }

void lt_perf(int cycles, int uops) {
  char msg[200];
  double rate = (double)uops / (double)cycles;
  printf("%s: %d micro-operations in %d cycles, %.3f per cycle\n", test_name, uops, cycles,
         rate);
  /* One element group per cycle, less the pipeline fill of one tap. */
  if (uops < cycles - 16) {
    snprintf(msg, sizeof(msg), "rate %.3f below one element group per cycle", rate);
    fail_note(msg);
  } else {
    passed++;
  }
}

/* Pattern of test item index: its words, which are sent, the slot,
 * IDLE_CYCLES, the abort and reset delays, and whether its pushes are held
 * at 0. */
void lt_pattern(int index, svBitVecVal *words, int *sent, int *slot, int *idle, int *abort_after,
                int *reset_after, int *stuck_push) {
  const pattern_t *p = &patterns[index];
  int w;
  for (w = 0; w < 8; w++) {
    words[2 * w] = (uint32_t)p->word[w];
    words[2 * w + 1] = (uint32_t)(p->word[w] >> 32);
  }
  *sent = p->sent;
  *slot = p->slot;
  *idle = p->idle;
  *abort_after = p->abort_after;
  *reset_after = p->reset_after;
  *stuck_push = p->stuck_push;
}

void lt_test_answer(int index, int result) {
  char msg[200];
  pattern_t *p = &patterns[index];
  if (p->answered) {
    snprintf(msg, sizeof(msg), "test %d answered twice", index);
    fail_note(msg);
    return;
  }
  p->answered = 1;
  if (result != p->expect) {
    snprintf(msg, sizeof(msg), "test %d (ctrl %016llx, slot %d): answer %d, expected %d", index,
             (unsigned long long)p->word[0], p->slot, result, p->expect);
    fail_note(msg);
  } else {
    passed++;
  }
}

int lt_report(void) {
  close_test();
  printf("%d passed, %d failed\n", tests_passed, tests_failed);
  return failed != 0;
}

#ifdef __cplusplus
}
#endif
