/* ==========================================================================
 * nk_vector.c : integer Zve64x vector subset, VLEN 512
 * ========================================================================== */
#include <string.h>

#include "nk_model.h"

__extension__ typedef __int128 i128_t;
__extension__ typedef unsigned __int128 u128_t;

#define VILL       (1ull << 63)
#define VSEW(t)    (((t) >> 3) & 7)
#define VLMUL(t)   ((t) & 7)

#define RM_RNU 0
#define RM_RNE 1
#define RM_RDN 2
#define RM_ROD 3

/* ==========================================================================
 * Element access in the architectural byte layout
 * ========================================================================== */

static uint8_t *vbyte(nk_hart_t *h, int reg, uint64_t offset)
{
  uint64_t at = (uint64_t)reg * NK_VLENB + offset;
  return at < 32ull * NK_VLENB ? &h->vreg[0][0] + at : NULL;
}

static uint64_t vget(nk_hart_t *h, int reg, uint64_t i, int eb)
{
  uint64_t v = 0;
  for (int k = eb - 1; k >= 0; k--) {
    uint8_t *p = vbyte(h, reg, i * (uint64_t)eb + (uint64_t)k);
    v = (v << 8) | (p ? *p : 0);
  }
  return v;
}

static void vput(nk_hart_t *h, int reg, uint64_t i, int eb, uint64_t v)
{
  for (int k = 0; k < eb; k++) {
    uint8_t *p = vbyte(h, reg, i * (uint64_t)eb + (uint64_t)k);
    if (p)
      *p = (uint8_t)(v >> (8 * k));
  }
}

static int mbit(nk_hart_t *h, int reg, uint64_t i)
{
  return (h->vreg[reg][i >> 3] >> (i & 7)) & 1;
}

static void mput(nk_hart_t *h, int reg, uint64_t i, int bit)
{
  uint8_t *p = &h->vreg[reg][i >> 3];
  *p = (uint8_t)((*p & ~(1u << (i & 7))) | ((unsigned)(bit & 1) << (i & 7)));
}

static uint64_t zmask(int eb) { return eb == 8 ? ~0ull : ((1ull << (8 * eb)) - 1); }

static int64_t sx(uint64_t v, int eb)
{
  if (eb == 8)
    return (int64_t)v;
  unsigned sh = 64u - 8u * (unsigned)eb;
  return (int64_t)(v << sh) >> sh;
}

static uint64_t zx(uint64_t v, int eb) { return v & zmask(eb); }

static int64_t smax(int eb) { return (int64_t)(zmask(eb) >> 1); }
static int64_t smin(int eb) { return -smax(eb) - 1; }

/* ==========================================================================
 * Fixed-point rounding
 * ========================================================================== */

static u128_t round_inc(u128_t v, unsigned d, uint32_t vxrm)
{
  if (d == 0)
    return 0;
  unsigned bit_d1 = (unsigned)((v >> (d - 1)) & 1);
  u128_t below = d >= 2 ? (v & ((((u128_t)1) << (d - 1)) - 1)) : 0;
  unsigned bit_d = (unsigned)((v >> d) & 1);
  switch (vxrm) {
  case RM_RNU: return bit_d1;
  case RM_RNE: return bit_d1 && (below != 0 || bit_d);
  case RM_RDN: return 0;
  default:     return !bit_d && (bit_d1 || below != 0);
  }
}

static i128_t sround_shift(i128_t v, unsigned d, uint32_t vxrm)
{
  return (v >> d) + (i128_t)round_inc((u128_t)v, d, vxrm);
}

static u128_t uround_shift(u128_t v, unsigned d, uint32_t vxrm)
{
  return (v >> d) + round_inc(v, d, vxrm);
}

/* ==========================================================================
 * vtype and CSRs
 * ========================================================================== */

void nk_vec_reset(nk_hart_t *h)
{
  h->vtype = VILL;
  h->vl = 0;
  h->vstart = 0;
  h->vxrm = 0;
  h->vxsat = 0;
}

int nk_vec_csr(nk_hart_t *h, int csr, uint64_t *value, int write, uint64_t wvalue)
{
  switch (csr) {
  case 0x008:
    *value = h->vstart;
    if (write)
      h->vstart = wvalue & 0x1ff;
    return 0;
  case 0x009:
    *value = h->vxsat;
    if (write)
      h->vxsat = (uint32_t)wvalue & 1;
    return 0;
  case 0x00a:
    *value = h->vxrm;
    if (write)
      h->vxrm = (uint32_t)wvalue & 3;
    return 0;
  case 0x00f:
    *value = ((uint64_t)h->vxrm << 1) | h->vxsat;
    if (write) {
      h->vxsat = (uint32_t)wvalue & 1;
      h->vxrm = (uint32_t)(wvalue >> 1) & 3;
    }
    return 0;
  case 0xc20: *value = h->vl; return 0;
  case 0xc21: *value = h->vtype; return 0;
  case 0xc22: *value = NK_VLENB; return 0;
  default:    return 1;
  }
}

/* LMUL in eighths: 8 is LMUL 1 */
static int lmul8_of(uint64_t vtype)
{
  static const int table[8] = {8, 16, 32, 64, 0, 1, 2, 4};
  return table[VLMUL(vtype)];
}

static uint64_t set_vtype(nk_model_t *m, nk_hart_t *h, uint64_t vtype, uint64_t avl, int keep_vl)
{
  int sew = 8 << VSEW(vtype);
  int lmul8 = lmul8_of(vtype);
  int legal = (vtype >> 8) == 0 && VSEW(vtype) <= 3 && lmul8 != 0;

  if (legal && lmul8 < 8) {
    if (!m->opt.fractional_lmul || sew * 8 > lmul8 * NK_ELEN)
      legal = 0;
  }
  if (!legal) {
    h->vtype = VILL;
    h->vl = 0;
    h->vstart = 0;
    return 0;
  }
  uint64_t vlmax = (uint64_t)(NK_VLEN / sew) * (uint64_t)lmul8 / 8;
  h->vtype = vtype;
  if (keep_vl)
    h->vl = h->vl < vlmax ? h->vl : vlmax;
  else
    h->vl = avl < vlmax ? avl : vlmax;
  h->vstart = 0;
  return h->vl;
}

/* ==========================================================================
 * Register group rules
 * ========================================================================== */

/* Registers spanned by a group of EMUL (in eighths), 0 when EMUL is illegal. */
static int group_regs(int emul8)
{
  if (emul8 < 1 || emul8 > 64)
    return 0;
  return emul8 < 8 ? 1 : emul8 / 8;
}

static int aligned(int reg, int regs) { return regs && (reg % regs) == 0 && reg + regs <= 32; }

static int overlap(int a, int an, int b, int bn) { return a < b + bn && b < a + an; }

/* Destination and source may share registers only in the ways RVV permits. */
static int overlap_ok(int vd, int dregs, int deew, int vs, int sregs, int seew, int semul8)
{
  if (!overlap(vd, dregs, vs, sregs))
    return 1;
  if (deew == seew)
    return 1;
  if (deew < seew)
    return vd == vs;
  if (semul8 < 8)
    return 0;
  return vs + sregs == vd + dregs;
}

/* ==========================================================================
 * Memory accesses
 * ========================================================================== */

/* Lowest and highest tile memory byte that the current vector load read. */
static uint64_t load_first, load_last;

static int vmem(nk_model_t *m, int hart, uint64_t addr, int eb, int store, uint64_t *value)
{
  if (nk_mem_is_ctrl(addr) && !(addr & (uint64_t)(eb - 1)))
    return store ? NK_CAUSE_STORE_ACCESS : NK_CAUSE_LOAD_ACCESS;
  if (store && m->opt.ordered && nk_mem_is_smem(addr))
    nk_vec_store_old(m, hart, addr, eb);
  int cause = nk_hart_data_access(m, hart, addr, eb, store ? NK_ACC_STORE : NK_ACC_LOAD, value);
  if (!cause && !store && nk_mem_is_smem(addr) && m->opt.ordered) {
    nk_vec_note_read(m, hart, addr);
    nk_vload_value(m, hart, addr, eb, value);
  }
  if (!cause && !store && nk_mem_is_smem(addr)) {
    if (addr < load_first)
      load_first = addr;
    if (addr + (uint64_t)eb - 1 > load_last)
      load_last = addr + (uint64_t)eb - 1;
  }
  return cause;
}

static int vec_load_store_body(nk_model_t *m, int hart, uint32_t insn, nk_commit_t *c);

/* In ordered mode the banks report vector reads too; the model lets them
 * through by the 64-byte blocks the load spanned, since nk_vlsu may read
 * whole words and blocks around the elements. */
static int vec_load_store(nk_model_t *m, int hart, uint32_t insn, nk_commit_t *c)
{
  load_first = ~0ull;
  load_last = 0;
  m->hart[hart].vinst++;

  /* A vector memory instruction starts only after every older scalar store,
     SC and AMO is acknowledged, but it may retire before; they are applied
     now. */
  if (m->opt.ordered)
    nk_order_apply_stores(m, hart);
  int result = vec_load_store_body(m, hart, insn, c);
  if (m->opt.ordered && !m->opt.vreq_observed && load_first <= load_last)
    nk_vec_expect_range(m, hart, load_first & ~63ull, load_last | 63ull);
  return result;
}

static int vec_load_store_body(nk_model_t *m, int hart, uint32_t insn, nk_commit_t *c)
{
  nk_hart_t *h = &m->hart[hart];
  int store = (insn & 0x7f) == 0x27;
  int width = (insn >> 12) & 7;
  int vd = (insn >> 7) & 0x1f;
  int rs1 = (insn >> 15) & 0x1f;
  int field = (insn >> 20) & 0x1f;
  int vm = (insn >> 25) & 1;
  int mop = (insn >> 26) & 3;
  int mew = (insn >> 28) & 1;
  int nf = (int)(insn >> 29) + 1;
  int eb;

  switch (width) {
  case 0: eb = 1; break;
  case 5: eb = 2; break;
  case 6: eb = 4; break;
  case 7: eb = 8; break;
  default: return -1;
  }
  if (mew)
    return -1;

  uint64_t base = h->x[rs1];
  uint64_t vstart = h->vstart;

  /* whole register */
  if (mop == 0 && field == 8) {
    if (!vm || (nf != 1 && nf != 2 && nf != 4 && nf != 8) || !aligned(vd, nf))
      return -1;
    if (store && eb != 1)
      return -1;
    uint64_t evl = (uint64_t)nf * NK_VLENB / (uint64_t)eb;
    for (uint64_t i = vstart; i < evl; i++) {
      uint64_t addr = base + i * (uint64_t)eb;
      uint64_t v = store ? vget(h, vd, i, eb) : 0;
      int cause = vmem(m, hart, addr, eb, store, &v);
      if (cause) {
        h->vstart = i;
        c->mem_addr = addr;
        return cause;
      }
      if (!store)
        vput(h, vd, i, eb, v);
    }
    h->vstart = 0;
    if (!store) {
      c->vd_valid = 1;
      c->vd = vd;
      c->vd_count = nf;
    }
    return 0;
  }

  if (h->vtype & VILL)
    return -1;
  if (nf != 1)
    return -1;

  int sew_b = 1 << VSEW(h->vtype);
  int lmul8 = lmul8_of(h->vtype);
  uint64_t vl = h->vl;

  /* mask load and store */
  if (mop == 0 && field == 0xb) {
    if (!vm || eb != 1)
      return -1;
    uint64_t evl = (vl + 7) / 8;
    for (uint64_t i = vstart; i < evl; i++) {
      uint64_t addr = base + i;
      uint64_t v = store ? h->vreg[vd][i] : 0;
      int cause = vmem(m, hart, addr, 1, store, &v);
      if (cause) {
        h->vstart = i;
        c->mem_addr = addr;
        return cause;
      }
      if (!store)
        h->vreg[vd][i] = (uint8_t)v;
    }
    h->vstart = 0;
    if (!store) {
      c->vd_valid = 1;
      c->vd = vd;
      c->vd_count = 1;
    }
    return 0;
  }

  int indexed = mop == 1 || mop == 3;
  int data_eb = indexed ? sew_b : eb;
  int data_emul8 = indexed ? lmul8 : lmul8 * eb / sew_b;
  int data_regs = group_regs(data_emul8);
  int index_emul8 = lmul8 * eb / sew_b;
  int index_regs = indexed ? group_regs(index_emul8) : 0;
  int vs2 = field;

  if (!data_regs || !aligned(vd, data_regs))
    return -1;
  if (indexed && (!index_regs || !aligned(vs2, index_regs)))
    return -1;
  if (!vm && !store && vd == 0)
    return -1;
  if (mop == 0 && field != 0 && field != 0x10)
    return -1;
  if (store && mop == 0 && field == 0x10)
    return -1;
  if (indexed && !store &&
      !overlap_ok(vd, data_regs, data_eb, vs2, index_regs, eb, index_emul8))
    return -1;

  int fault_first = !store && mop == 0 && field == 0x10;
  int64_t stride = mop == 2 ? (int64_t)h->x[vs2] : (int64_t)eb;

  for (uint64_t i = vstart; i < vl; i++) {
    if (!vm && !mbit(h, 0, i))
      continue;
    uint64_t addr;
    if (indexed)
      addr = base + zx(vget(h, vs2, i, eb), eb);
    else
      addr = base + (uint64_t)((int64_t)i * stride);
    uint64_t v = store ? vget(h, vd, i, data_eb) : 0;
    int cause = vmem(m, hart, addr, data_eb, store, &v);
    if (cause) {
      if (fault_first && i > 0) {
        h->vl = i;
        break;
      }
      h->vstart = i;
      c->mem_addr = addr;
      return cause;
    }
    if (!store)
      vput(h, vd, i, data_eb, v);
  }
  h->vstart = 0;
  if (!store) {
    c->vd_valid = 1;
    c->vd = vd;
    c->vd_count = data_regs;
  }
  return 0;
}

/* ==========================================================================
 * Single-width integer and fixed-point operations
 * ========================================================================== */

enum {
  OP_ADD, OP_SUB, OP_RSUB, OP_MINU, OP_MIN, OP_MAXU, OP_MAX, OP_AND, OP_OR, OP_XOR,
  OP_SADDU, OP_SADD, OP_SSUBU, OP_SSUB, OP_SLL, OP_SRL, OP_SRA, OP_SSRL, OP_SSRA,
  OP_SMUL, OP_AADDU, OP_AADD, OP_ASUBU, OP_ASUB, OP_DIVU, OP_DIV, OP_REMU, OP_REM,
  OP_MULHU, OP_MUL, OP_MULHSU, OP_MULH, OP_MERGE
};

static uint64_t alu(nk_hart_t *h, int op, uint64_t a, uint64_t b, int eb)
{
  /* a is vs2, b is vs1, rs1 or the immediate */
  unsigned shmask = 8u * (unsigned)eb - 1;
  int64_t sa = sx(a, eb), sb = sx(b, eb);
  uint64_t ua = zx(a, eb), ub = zx(b, eb);
  unsigned bits = 8u * (unsigned)eb;

  switch (op) {
  case OP_ADD:   return ua + ub;
  case OP_SUB:   return ua - ub;
  case OP_RSUB:  return ub - ua;
  case OP_MINU:  return ua < ub ? ua : ub;
  case OP_MIN:   return sa < sb ? ua : ub;
  case OP_MAXU:  return ua > ub ? ua : ub;
  case OP_MAX:   return sa > sb ? ua : ub;
  case OP_AND:   return ua & ub;
  case OP_OR:    return ua | ub;
  case OP_XOR:   return ua ^ ub;
  case OP_SLL:   return ua << (ub & shmask);
  case OP_SRL:   return ua >> (ub & shmask);
  case OP_SRA:   return (uint64_t)(sa >> (ub & shmask));
  case OP_MERGE: return ub;
  case OP_SADDU: {
    u128_t s = (u128_t)ua + ub;
    if (s > zmask(eb)) {
      h->vxsat = 1;
      return zmask(eb);
    }
    return (uint64_t)s;
  }
  case OP_SSUBU:
    if (ua < ub) {
      h->vxsat = 1;
      return 0;
    }
    return ua - ub;
  case OP_SADD:
  case OP_SSUB: {
    i128_t s = op == OP_SADD ? (i128_t)sa + sb : (i128_t)sa - sb;
    if (s > smax(eb)) {
      h->vxsat = 1;
      return (uint64_t)smax(eb);
    }
    if (s < smin(eb)) {
      h->vxsat = 1;
      return (uint64_t)smin(eb);
    }
    return (uint64_t)(int64_t)s;
  }
  case OP_SSRL:
    return (uint64_t)uround_shift(ua, ub & shmask, h->vxrm);
  case OP_SSRA:
    return (uint64_t)sround_shift(sa, ub & shmask, h->vxrm);
  case OP_SMUL: {
    if (sa == smin(eb) && sb == smin(eb)) {
      h->vxsat = 1;
      return (uint64_t)smax(eb);
    }
    i128_t p = (i128_t)sa * sb;
    return (uint64_t)(int64_t)sround_shift(p, bits - 1, h->vxrm);
  }
  case OP_AADDU:
    return (uint64_t)uround_shift((u128_t)ua + ub, 1, h->vxrm);
  case OP_AADD:
    return (uint64_t)(int64_t)sround_shift((i128_t)sa + sb, 1, h->vxrm);
  case OP_ASUBU:
    return (uint64_t)(int64_t)sround_shift((i128_t)ua - (i128_t)ub, 1, h->vxrm);
  case OP_ASUB:
    return (uint64_t)(int64_t)sround_shift((i128_t)sa - sb, 1, h->vxrm);
  case OP_DIVU:  return ub ? ua / ub : zmask(eb);
  case OP_REMU:  return ub ? ua % ub : ua;
  case OP_DIV:
    if (sb == 0)
      return zmask(eb);
    if (sa == smin(eb) && sb == -1)
      return ua;
    return (uint64_t)(sa / sb);
  case OP_REM:
    if (sb == 0)
      return ua;
    if (sa == smin(eb) && sb == -1)
      return 0;
    return (uint64_t)(sa % sb);
  case OP_MUL:   return ua * ub;
  case OP_MULHU: return (uint64_t)(((u128_t)ua * ub) >> bits);
  case OP_MULH:  return (uint64_t)(((i128_t)sa * sb) >> bits);
  case OP_MULHSU:
    return (uint64_t)(((i128_t)sa * (i128_t)ub) >> bits);
  default:
    return 0;
  }
}

/* ==========================================================================
 * OP-V dispatch
 * ========================================================================== */

typedef struct {
  nk_hart_t *h;
  int        f3;
  int        f6;
  int        vm;
  int        vd;
  int        vs1;
  int        vs2;
  uint64_t   scalar;  /* rs1 value or immediate, for the .vx and .vi forms */
  int        sew_b;
  int        lmul8;
  int        regs;
  uint64_t   vl;
  uint64_t   vstart;
  uint64_t   vlmax;
} vop_t;

static int active(vop_t *o, uint64_t i) { return o->vm || mbit(o->h, 0, i); }

static uint64_t operand1(vop_t *o, uint64_t i, int eb)
{
  if (o->f3 == 0 || o->f3 == 2)
    return vget(o->h, o->vs1, i, eb);
  return o->scalar;
}

static void mark_vd(nk_commit_t *c, int vd, int regs)
{
  c->vd_valid = 1;
  c->vd = vd;
  c->vd_count = regs;
}

/* elementwise, same width */
static int do_single(vop_t *o, int op, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;

  if (!aligned(o->vd, o->regs) || !aligned(o->vs2, o->regs))
    return -1;
  if ((o->f3 == 0 || o->f3 == 2) && !aligned(o->vs1, o->regs))
    return -1;
  if (!o->vm && o->vd == 0 && op != OP_MERGE)
    return -1;
  for (uint64_t i = o->vstart; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    vput(h, o->vd, i, eb, alu(h, op, vget(h, o->vs2, i, eb), operand1(o, i, eb), eb));
  }
  mark_vd(c, o->vd, o->regs);
  return 0;
}

static int do_merge(vop_t *o, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;

  if (!aligned(o->vd, o->regs))
    return -1;
  if (o->vm && o->vs2 != 0)
    return -1;
  if (!o->vm && (o->vd == 0 || !aligned(o->vs2, o->regs)))
    return -1;
  if ((o->f3 == 0) && !aligned(o->vs1, o->regs))
    return -1;
  for (uint64_t i = o->vstart; i < o->vl; i++) {
    uint64_t v = (o->vm || mbit(h, 0, i)) ? operand1(o, i, eb) : vget(h, o->vs2, i, eb);
    vput(h, o->vd, i, eb, v);
  }
  mark_vd(c, o->vd, o->regs);
  return 0;
}

/* A mask result may share only the lowest register of a vs2 or vs1 group. */
static int mask_overlap_ok(vop_t *o)
{
  if (o->regs == 1)
    return 1;
  if (overlap(o->vd, 1, o->vs2, o->regs) && o->vd != o->vs2)
    return 0;
  if (o->f3 == 0 && overlap(o->vd, 1, o->vs1, o->regs) && o->vd != o->vs1)
    return 0;
  return 1;
}

/* carry and borrow forms; mask form writes a mask */
static int do_carry(vop_t *o, int sub, int mask_out, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;

  if (!aligned(o->vs2, o->regs) || ((o->f3 == 0) && !aligned(o->vs1, o->regs)))
    return -1;
  if (!mask_out && (o->vm || o->vd == 0 || !aligned(o->vd, o->regs)))
    return -1;
  if (mask_out && !mask_overlap_ok(o))
    return -1;

  for (uint64_t i = o->vstart; i < o->vl; i++) {
    uint64_t a = zx(vget(h, o->vs2, i, eb), eb);
    uint64_t b = zx(operand1(o, i, eb), eb);
    uint64_t cin = o->vm ? 0 : (uint64_t)mbit(h, 0, i);
    if (!mask_out) {
      vput(h, o->vd, i, eb, sub ? a - b - cin : a + b + cin);
    } else {
      u128_t r = sub ? (u128_t)a - b - cin : (u128_t)a + b + cin;
      int out = sub ? ((i128_t)a - (i128_t)b - (i128_t)cin) < 0 : (r >> (8 * eb)) != 0;
      mput(h, o->vd, i, out);
    }
  }
  mark_vd(c, o->vd, mask_out ? 1 : o->regs);
  return 0;
}

static int do_compare(vop_t *o, int kind, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;

  if (!aligned(o->vs2, o->regs) || ((o->f3 == 0) && !aligned(o->vs1, o->regs)))
    return -1;
  if (!mask_overlap_ok(o))
    return -1;
  for (uint64_t i = o->vstart; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    uint64_t a = zx(vget(h, o->vs2, i, eb), eb);
    uint64_t b = zx(operand1(o, i, eb), eb);
    int64_t sa = sx(a, eb), sb = sx(b, eb);
    int r = 0;
    switch (kind) {
    case 0x18: r = a == b; break;
    case 0x19: r = a != b; break;
    case 0x1a: r = a < b; break;
    case 0x1b: r = sa < sb; break;
    case 0x1c: r = a <= b; break;
    case 0x1d: r = sa <= sb; break;
    case 0x1e: r = a > b; break;
    case 0x1f: r = sa > sb; break;
    }
    mput(h, o->vd, i, r);
  }
  mark_vd(c, o->vd, 1);
  return 0;
}

/* narrowing shifts and clips: vs2 at 2*SEW */
static int do_narrow(vop_t *o, int kind, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;
  int wb = 2 * eb;
  int wregs = group_regs(o->lmul8 * 2);

  if (eb == 8 || !wregs || !aligned(o->vs2, wregs) || !aligned(o->vd, o->regs))
    return -1;
  if (o->f3 == 0 && !aligned(o->vs1, o->regs))
    return -1;
  if (!o->vm && o->vd == 0)
    return -1;
  if (!overlap_ok(o->vd, o->regs, eb, o->vs2, wregs, wb, o->lmul8 * 2))
    return -1;
  unsigned shmask = 16u * (unsigned)eb - 1;
  for (uint64_t i = o->vstart; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    uint64_t a = vget(h, o->vs2, i, wb);
    unsigned sh = (unsigned)(operand1(o, i, eb) & shmask);
    uint64_t r;
    switch (kind) {
    case 0x2c: r = zx(a, wb) >> sh; break;
    case 0x2d: r = (uint64_t)(sx(a, wb) >> sh); break;
    case 0x2e: {
      u128_t v = uround_shift(zx(a, wb), sh, h->vxrm);
      if (v > zmask(eb)) {
        h->vxsat = 1;
        v = zmask(eb);
      }
      r = (uint64_t)v;
      break;
    }
    default: {
      i128_t v = sround_shift(sx(a, wb), sh, h->vxrm);
      if (v > smax(eb)) {
        h->vxsat = 1;
        v = smax(eb);
      } else if (v < smin(eb)) {
        h->vxsat = 1;
        v = smin(eb);
      }
      r = (uint64_t)(int64_t)v;
      break;
    }
    }
    vput(h, o->vd, i, eb, r);
  }
  mark_vd(c, o->vd, o->regs);
  return 0;
}

/* widening arithmetic and multiply-accumulate */
static int do_widen(vop_t *o, int kind, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;
  int wb = 2 * eb;
  int wregs = group_regs(o->lmul8 * 2);
  int wide_vs2 = kind >= 0x34 && kind <= 0x37;

  if (eb == 8 || !wregs || !aligned(o->vd, wregs))
    return -1;
  if (wide_vs2 ? !aligned(o->vs2, wregs) : !aligned(o->vs2, o->regs))
    return -1;
  if (o->f3 == 2 && !aligned(o->vs1, o->regs))
    return -1;
  if (!o->vm && o->vd == 0)
    return -1;
  if (!wide_vs2 && !overlap_ok(o->vd, wregs, wb, o->vs2, o->regs, eb, o->lmul8))
    return -1;
  if (o->f3 == 2 && !overlap_ok(o->vd, wregs, wb, o->vs1, o->regs, eb, o->lmul8))
    return -1;

  for (uint64_t i = o->vstart; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    uint64_t a = wide_vs2 ? vget(h, o->vs2, i, wb) : vget(h, o->vs2, i, eb);
    uint64_t b = operand1(o, i, eb);
    uint64_t d = vget(h, o->vd, i, wb);
    int64_t sa = wide_vs2 ? sx(a, wb) : sx(a, eb);
    uint64_t ua = wide_vs2 ? zx(a, wb) : zx(a, eb);
    int64_t sb = sx(b, eb);
    uint64_t ub = zx(b, eb);
    uint64_t r;
    switch (kind) {
    case 0x30: r = ua + ub; break;
    case 0x31: r = (uint64_t)(sa + sb); break;
    case 0x32: r = ua - ub; break;
    case 0x33: r = (uint64_t)(sa - sb); break;
    case 0x34: r = ua + ub; break;
    case 0x35: r = (uint64_t)(sa + sb); break;
    case 0x36: r = ua - ub; break;
    case 0x37: r = (uint64_t)(sa - sb); break;
    case 0x38: r = ua * ub; break;
    case 0x3a: r = (uint64_t)(sa * (int64_t)ub); break;
    case 0x3b: r = (uint64_t)(sa * sb); break;
    case 0x3c: r = d + ub * ua; break;
    case 0x3d: r = d + (uint64_t)(sb * sa); break;
    case 0x3e: r = d + (uint64_t)((int64_t)ub * sa); break;
    case 0x3f: r = d + (uint64_t)(sb * (int64_t)ua); break;
    default:   return -1;
    }
    vput(h, o->vd, i, wb, r);
  }
  mark_vd(c, o->vd, wregs);
  return 0;
}

/* single-width multiply-add: vd is an operand */
static int do_madd(vop_t *o, int kind, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;

  if (!aligned(o->vd, o->regs) || !aligned(o->vs2, o->regs))
    return -1;
  if (o->f3 == 2 && !aligned(o->vs1, o->regs))
    return -1;
  if (!o->vm && o->vd == 0)
    return -1;
  for (uint64_t i = o->vstart; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    uint64_t a = vget(h, o->vs2, i, eb);
    uint64_t b = operand1(o, i, eb);
    uint64_t d = vget(h, o->vd, i, eb);
    uint64_t r;
    switch (kind) {
    case 0x29: r = b * d + a; break;
    case 0x2b: r = a - b * d; break;
    case 0x2d: r = b * a + d; break;
    default:   r = d - b * a; break;
    }
    vput(h, o->vd, i, eb, r);
  }
  mark_vd(c, o->vd, o->regs);
  return 0;
}

static int do_reduction(vop_t *o, int kind, int widening, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;
  int ab = widening ? 2 * eb : eb;

  if (o->vstart != 0 || !aligned(o->vs2, o->regs))
    return -1;
  if (widening && eb == 8)
    return -1;
  if (o->vl == 0)
    return 0;
  uint64_t acc = vget(h, o->vs1, 0, ab);
  for (uint64_t i = 0; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    uint64_t e = vget(h, o->vs2, i, eb);
    if (widening) {
      e = kind == 0x30 ? zx(e, eb) : (uint64_t)sx(e, eb);
      acc += e;
      continue;
    }
    switch (kind) {
    case 0x00: acc = acc + e; break;
    case 0x01: acc = acc & e; break;
    case 0x02: acc = acc | e; break;
    case 0x03: acc = acc ^ e; break;
    case 0x04: acc = zx(acc, eb) < zx(e, eb) ? acc : e; break;
    case 0x05: acc = sx(acc, eb) < sx(e, eb) ? acc : e; break;
    case 0x06: acc = zx(acc, eb) > zx(e, eb) ? acc : e; break;
    default:   acc = sx(acc, eb) > sx(e, eb) ? acc : e; break;
    }
  }
  vput(h, o->vd, 0, ab, acc);
  mark_vd(c, o->vd, 1);
  return 0;
}

static int do_slide(vop_t *o, int up, int one, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int eb = o->sew_b;
  uint64_t offset = one ? 1 : o->scalar;

  if (!aligned(o->vd, o->regs) || !aligned(o->vs2, o->regs))
    return -1;
  if (!o->vm && o->vd == 0)
    return -1;
  if (up && overlap(o->vd, o->regs, o->vs2, o->regs))
    return -1;

  uint64_t src[8 * NK_VLENB];
  for (uint64_t i = 0; i < o->vlmax; i++)
    src[i] = vget(h, o->vs2, i, eb);

  for (uint64_t i = o->vstart; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    uint64_t v;
    if (up) {
      if (i < offset)
        continue;
      v = (one && i == 0) ? o->scalar : src[i - offset];
    } else if (one && i == o->vl - 1) {
      v = o->scalar;
    } else {
      v = (i + offset < o->vlmax && i + offset >= i) ? src[i + offset] : 0;
    }
    vput(h, o->vd, i, eb, v);
  }
  if (up && one && o->vstart == 0 && o->vl > 0 && active(o, 0))
    vput(h, o->vd, 0, eb, o->scalar);
  mark_vd(c, o->vd, o->regs);
  return 0;
}

static int do_mask_logic(vop_t *o, int kind, nk_commit_t *c)
{
  nk_hart_t *h = o->h;

  if (!o->vm)
    return -1;
  for (uint64_t i = o->vstart; i < o->vl; i++) {
    int a = mbit(h, o->vs2, i), b = mbit(h, o->vs1, i), r;
    switch (kind) {
    case 0x18: r = a & !b; break;
    case 0x19: r = a & b; break;
    case 0x1a: r = a | b; break;
    case 0x1b: r = a ^ b; break;
    case 0x1c: r = a | !b; break;
    case 0x1d: r = !(a & b); break;
    case 0x1e: r = !(a | b); break;
    default:   r = !(a ^ b); break;
    }
    mput(h, o->vd, i, r);
  }
  mark_vd(c, o->vd, 1);
  return 0;
}

static int do_extend(vop_t *o, int sel, nk_commit_t *c)
{
  nk_hart_t *h = o->h;
  int factor = sel <= 3 ? 8 : sel <= 5 ? 4 : 2;
  int sign = sel & 1;
  int eb = o->sew_b;
  int sb = eb / factor;
  int sregs = group_regs(o->lmul8 / factor);

  if (sel < 2 || sel > 7 || sb < 1 || !sregs || !aligned(o->vd, o->regs) ||
      !aligned(o->vs2, sregs))
    return -1;
  if (!o->vm && o->vd == 0)
    return -1;
  if (!overlap_ok(o->vd, o->regs, eb, o->vs2, sregs, sb, o->lmul8 / factor))
    return -1;
  for (uint64_t i = o->vstart; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    uint64_t v = vget(h, o->vs2, i, sb);
    vput(h, o->vd, i, eb, sign ? (uint64_t)sx(v, sb) : zx(v, sb));
  }
  mark_vd(c, o->vd, o->regs);
  return 0;
}

/* vid.v honours vstart; viota.m and the mask scans need it to be zero */
static int do_mask_unary(vop_t *o, int sel, nk_commit_t *c)
{
  nk_hart_t *h = o->h;

  if (sel == 0x11) {
    if (o->vs2 != 0 || !aligned(o->vd, o->regs) || (!o->vm && o->vd == 0))
      return -1;
    for (uint64_t i = o->vstart; i < o->vl; i++)
      if (active(o, i))
        vput(h, o->vd, i, o->sew_b, i);
    mark_vd(c, o->vd, o->regs);
    return 0;
  }
  if (o->vstart != 0)
    return -1;
  if (sel == 0x10) {
    if (!aligned(o->vd, o->regs) || (!o->vm && o->vd == 0) ||
        overlap(o->vd, o->regs, o->vs2, 1))
      return -1;
    uint64_t sum = 0;
    for (uint64_t i = 0; i < o->vl; i++) {
      if (!active(o, i))
        continue;
      vput(h, o->vd, i, o->sew_b, sum);
      sum += (uint64_t)mbit(h, o->vs2, i);
    }
    mark_vd(c, o->vd, o->regs);
    return 0;
  }
  if (sel < 1 || sel > 3 || o->vd == o->vs2 || (!o->vm && o->vd == 0))
    return -1;
  int found = 0;
  for (uint64_t i = 0; i < o->vl; i++) {
    if (!active(o, i))
      continue;
    int bit = mbit(h, o->vs2, i);
    int r;
    if (sel == 1)
      r = !found && !bit;
    else if (sel == 3)
      r = !found;
    else
      r = !found && bit;
    if (bit)
      found = 1;
    mput(h, o->vd, i, r);
  }
  mark_vd(c, o->vd, 1);
  return 0;
}

static int op_of_ivx(int f6)
{
  switch (f6) {
  case 0x00: return OP_ADD;
  case 0x02: return OP_SUB;
  case 0x03: return OP_RSUB;
  case 0x04: return OP_MINU;
  case 0x05: return OP_MIN;
  case 0x06: return OP_MAXU;
  case 0x07: return OP_MAX;
  case 0x09: return OP_AND;
  case 0x0a: return OP_OR;
  case 0x0b: return OP_XOR;
  case 0x20: return OP_SADDU;
  case 0x21: return OP_SADD;
  case 0x22: return OP_SSUBU;
  case 0x23: return OP_SSUB;
  case 0x25: return OP_SLL;
  case 0x27: return OP_SMUL;
  case 0x28: return OP_SRL;
  case 0x29: return OP_SRA;
  case 0x2a: return OP_SSRL;
  case 0x2b: return OP_SSRA;
  default:   return -1;
  }
}

static int op_of_mvx(int f6)
{
  switch (f6) {
  case 0x08: return OP_AADDU;
  case 0x09: return OP_AADD;
  case 0x0a: return OP_ASUBU;
  case 0x0b: return OP_ASUB;
  case 0x20: return OP_DIVU;
  case 0x21: return OP_DIV;
  case 0x22: return OP_REMU;
  case 0x23: return OP_REM;
  case 0x24: return OP_MULHU;
  case 0x25: return OP_MUL;
  case 0x26: return OP_MULHSU;
  case 0x27: return OP_MULH;
  default:   return -1;
  }
}

/* Forms allowed per funct6 of the OPIVV/OPIVX/OPIVI group: bit 0 vv, 1 vx, 2 vi. */
static int ivx_forms(int f6)
{
  switch (f6) {
  case 0x00: case 0x09: case 0x0a: case 0x0b: case 0x10: case 0x11: case 0x17:
  case 0x18: case 0x19: case 0x1c: case 0x1d: case 0x20: case 0x21: case 0x25:
  case 0x28: case 0x29: case 0x2a: case 0x2b: case 0x2c: case 0x2d: case 0x2e: case 0x2f:
    return 7;
  case 0x02: case 0x04: case 0x05: case 0x06: case 0x07: case 0x12: case 0x13:
  case 0x1a: case 0x1b: case 0x22: case 0x23:
    return 3;
  case 0x27:
    /* vsmul.vv and .vx; the .vi encoding is vmv<nr>r.v */
    return 7;
  case 0x03: case 0x1e: case 0x1f:
    return 6;
  case 0x0e: case 0x0f:
    return 6;
  case 0x30: case 0x31:
    return 1;
  default:
    return 0;
  }
}

static int vec_arith(nk_model_t *m, int hart, uint32_t insn, nk_commit_t *c)
{
  nk_hart_t *h = &m->hart[hart];
  vop_t o;

  o.h = h;
  o.f3 = (insn >> 12) & 7;
  o.f6 = (int)(insn >> 26);
  o.vm = (insn >> 25) & 1;
  o.vd = (insn >> 7) & 0x1f;
  o.vs1 = (insn >> 15) & 0x1f;
  o.vs2 = (insn >> 20) & 0x1f;

  if (o.f3 == 1 || o.f3 == 5)
    return -1;
  if (h->vtype & VILL) {
    /* whole-register moves do not depend on vtype */
    if (!(o.f3 == 3 && o.f6 == 0x27))
      return -1;
  }

  o.sew_b = 1 << VSEW(h->vtype);
  o.lmul8 = lmul8_of(h->vtype);
  o.regs = group_regs(o.lmul8);
  o.vl = h->vl;
  o.vstart = h->vstart;
  o.vlmax = (uint64_t)(NK_VLEN / (8 * o.sew_b)) * (uint64_t)o.lmul8 / 8;
  if (o.f3 == 3)
    o.scalar = (uint64_t)(int64_t)((int32_t)(o.vs1 << 27) >> 27);
  else
    o.scalar = h->x[o.vs1];

  int r = -1;
  int f6 = o.f6;

  if (o.f3 == 0 || o.f3 == 3 || o.f3 == 4) {
    int form = o.f3 == 0 ? 1 : o.f3 == 4 ? 2 : 4;
    if (!(ivx_forms(f6) & form))
      return -1;
    /* unsigned immediates */
    if (o.f3 == 3 && (f6 == 0x0e || f6 == 0x0f || (f6 >= 0x25 && f6 <= 0x2f)))
      o.scalar = (uint64_t)o.vs1;

    switch (f6) {
    case 0x0e: r = do_slide(&o, 1, 0, c); break;
    case 0x0f: r = do_slide(&o, 0, 0, c); break;
    case 0x10: r = do_carry(&o, 0, 0, c); break;
    case 0x11: r = do_carry(&o, 0, 1, c); break;
    case 0x12: r = do_carry(&o, 1, 0, c); break;
    case 0x13: r = do_carry(&o, 1, 1, c); break;
    case 0x17: r = do_merge(&o, c); break;
    case 0x18: case 0x19: case 0x1a: case 0x1b:
    case 0x1c: case 0x1d: case 0x1e: case 0x1f:
      r = do_compare(&o, f6, c);
      break;
    case 0x2c: case 0x2d: case 0x2e: case 0x2f:
      r = do_narrow(&o, f6, c);
      break;
    case 0x30: case 0x31:
      o.f3 = 0;
      r = do_reduction(&o, f6, 1, c);
      break;
    case 0x27:
      if (o.f3 == 3) {
        int nr = o.vs1 + 1;
        if (!o.vm || (nr != 1 && nr != 2 && nr != 4 && nr != 8) || !aligned(o.vd, nr) ||
            !aligned(o.vs2, nr))
          return -1;
        /* vstart counts elements of SEW, so the copy starts at its byte */
        uint64_t evl = (uint64_t)nr * NK_VLENB;
        for (uint64_t i = o.vstart * (uint64_t)o.sew_b; i < evl; i++)
          *vbyte(h, o.vd, i) = *vbyte(h, o.vs2, i);
        mark_vd(c, o.vd, nr);
        r = 0;
        break;
      }
      if (o.sew_b == 8)
        return -1;
      r = do_single(&o, OP_SMUL, c);
      break;
    default: {
      int op = op_of_ivx(f6);
      if (op < 0)
        return -1;
      r = do_single(&o, op, c);
      break;
    }
    }
  } else {
    /* OPMVV (2) and OPMVX (6) */
    int vv = o.f3 == 2;
    switch (f6) {
    case 0x00: case 0x01: case 0x02: case 0x03:
    case 0x04: case 0x05: case 0x06: case 0x07:
      if (!vv)
        return -1;
      r = do_reduction(&o, f6, 0, c);
      break;
    case 0x0e:
    case 0x0f:
      if (vv)
        return -1;
      r = do_slide(&o, f6 == 0x0e, 1, c);
      break;
    case 0x10:
      if (vv) {
        if (o.vs1 == 0x00) {
          if (!o.vm)
            return -1;
          uint64_t v = (uint64_t)sx(vget(h, o.vs2, 0, o.sew_b), o.sew_b);
          if (o.vd) {
            h->vscalar_rd |= 1u << o.vd;
            h->x[o.vd] = v;
            c->rd_valid = 1;
            c->rd = o.vd;
            c->rd_value = v;
          }
          r = 0;
        } else if (o.vs1 == 0x10 || o.vs1 == 0x11) {
          if (o.vstart != 0)
            return -1;
          int64_t first = -1;
          uint64_t count = 0;
          for (uint64_t i = 0; i < o.vl; i++) {
            if (!active(&o, i) || !mbit(h, o.vs2, i))
              continue;
            if (first < 0)
              first = (int64_t)i;
            count++;
          }
          uint64_t v = o.vs1 == 0x10 ? count : (uint64_t)first;
          if (o.vd) {
            h->vscalar_rd |= 1u << o.vd;
            h->x[o.vd] = v;
            c->rd_valid = 1;
            c->rd = o.vd;
            c->rd_value = v;
          }
          r = 0;
        }
      } else if (o.vs2 == 0 && o.vm) {
        if (o.vstart < o.vl)
          vput(h, o.vd, 0, o.sew_b, o.scalar);
        mark_vd(c, o.vd, 1);
        r = 0;
      }
      break;
    case 0x12:
      if (!vv)
        return -1;
      r = do_extend(&o, o.vs1, c);
      break;
    case 0x14:
      if (!vv)
        return -1;
      r = do_mask_unary(&o, o.vs1, c);
      break;
    case 0x18: case 0x19: case 0x1a: case 0x1b:
    case 0x1c: case 0x1d: case 0x1e: case 0x1f:
      if (!vv)
        return -1;
      r = do_mask_logic(&o, f6, c);
      break;
    case 0x24: case 0x26: case 0x27:
      if (o.sew_b == 8)
        return -1;
      r = do_single(&o, op_of_mvx(f6), c);
      break;
    case 0x29: case 0x2b: case 0x2d: case 0x2f:
      r = do_madd(&o, f6, c);
      break;
    case 0x30: case 0x31: case 0x32: case 0x33:
    case 0x34: case 0x35: case 0x36: case 0x37:
    case 0x38: case 0x3a: case 0x3b:
    case 0x3c: case 0x3d: case 0x3f:
      r = do_widen(&o, f6, c);
      break;
    case 0x3e:
      if (vv)
        return -1;
      r = do_widen(&o, f6, c);
      break;
    default: {
      int op = op_of_mvx(f6);
      if (op < 0)
        return -1;
      r = do_single(&o, op, c);
      break;
    }
    }
  }
  if (r == 0)
    h->vstart = 0;
  return r;
}

/* ==========================================================================
 * Entry
 * ========================================================================== */

/* Returns 0 when done, -1 for an illegal instruction, else a trap cause. */
int nk_vec_execute(nk_model_t *m, int hart, uint32_t insn, nk_commit_t *c)
{
  nk_hart_t *h = &m->hart[hart];
  uint32_t opc = insn & 0x7f;
  int f3 = (insn >> 12) & 7;

  if (opc == 0x07 || opc == 0x27)
    return vec_load_store(m, hart, insn, c);

  if (f3 != 7)
    return vec_arith(m, hart, insn, c);

  /* vsetvli, vsetivli, vsetvl */
  int rd = (insn >> 7) & 0x1f;
  int rs1 = (insn >> 15) & 0x1f;
  uint64_t vtype, avl;
  int keep = 0;

  if (!(insn >> 31)) {
    vtype = (insn >> 20) & 0x7ff;
    avl = h->x[rs1];
    if (rs1 == 0) {
      avl = ~0ull;
      keep = rd == 0;
    }
  } else if ((insn >> 30) == 3) {
    vtype = (insn >> 20) & 0x3ff;
    avl = (uint64_t)rs1;
  } else if ((insn >> 25) == 0x40) {
    vtype = h->x[(insn >> 20) & 0x1f];
    avl = h->x[rs1];
    if (rs1 == 0) {
      avl = ~0ull;
      keep = rd == 0;
    }
  } else {
    return -1;
  }
  uint64_t vl = set_vtype(m, h, vtype, avl, keep);
  if (rd) {
    h->x[rd] = vl;
    c->rd_valid = 1;
    c->rd = rd;
    c->rd_value = vl;
  }
  return 0;
}
