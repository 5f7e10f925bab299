/* ==========================================================================
 * lane_ref.c : reference model of the lane array
 * ========================================================================== */

#include <string.h>
#include "lane_ref.h"

typedef unsigned __int128 u128;
typedef __int128 s128;

/* ==========================================================================
 * State
 * ========================================================================== */

static uint64_t slice[5][64];
static int lane_map[4] = {0, 1, 2, 3};
static uint64_t red_total;
static uint64_t iota_count;

void ref_reset(void) {
  int lane;
  for (lane = 0; lane < 4; lane++) {
    lane_map[lane] = lane;
  }
  red_total = 0;
  iota_count = 0;
}

void ref_set_map(const int map[4]) { memcpy(lane_map, map, sizeof(lane_map)); }

static uint64_t *word(int lane, int addr) { return &slice[lane_map[lane]][addr & 63]; }

uint64_t ref_word(int lane, int addr) { return *word(lane, addr); }

void ref_write(int addr, const uint64_t data[4], const uint8_t be[4]) {
  int lane, byte;
  for (lane = 0; lane < 4; lane++) {
    uint64_t keep = 0;
    for (byte = 0; byte < 8; byte++) {
      if ((be[lane] >> byte) & 1) {
        keep |= 0xffull << (8 * byte);
      }
    }
    *word(lane, addr) = (*word(lane, addr) & ~keep) | (data[lane] & keep);
  }
}

/* ==========================================================================
 * Element arithmetic
 * ========================================================================== */

static int bits_of(int sew) { return 8 << sew; }

static uint64_t ones(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

static uint64_t get(uint64_t w, int width, int k) { return (w >> (k * width)) & ones(width); }

static uint64_t put(uint64_t w, int width, int k, uint64_t v) {
  uint64_t m = ones(width) << (k * width);
  return (w & ~m) | ((v << (k * width)) & m);
}

static int64_t sext(uint64_t v, int width) {
  if (width >= 64) {
    return (int64_t)v;
  }
  return (int64_t)(v << (64 - width)) >> (64 - width);
}

static int64_t smax(int width) { return (int64_t)(ones(width) >> 1); }
static int64_t smin(int width) { return -smax(width) - 1; }

/* Rounding increment of v >> d under vxrm, from the bits of v. */
static uint64_t round_bit(u128 v, int d, int vxrm) {
  uint64_t kept, drop_msb, drop_rest;
  if (d == 0) {
    return 0;
  }
  kept = (uint64_t)(v >> d) & 1;
  drop_msb = (uint64_t)(v >> (d - 1)) & 1;
  drop_rest = (d >= 2) ? ((v & ((((u128)1) << (d - 1)) - 1)) != 0) : 0;
  switch (vxrm) {
    case RNU: return drop_msb;
    case RNE: return drop_msb & (drop_rest | kept);
    case RDN: return 0;
    default: return !kept & (drop_msb | drop_rest);
  }
}

static s128 round_shift_s(s128 v, int d, int vxrm) {
  return (v >> d) + (s128)round_bit((u128)v, d, vxrm);
}

static u128 round_shift_u(u128 v, int d, int vxrm) { return (v >> d) + round_bit(v, d, vxrm); }

static uint64_t clamp_s(s128 v, int width, int *sat) {
  if (v > smax(width)) {
    *sat = 1;
    return (uint64_t)smax(width) & ones(width);
  }
  if (v < smin(width)) {
    *sat = 1;
    return (uint64_t)smin(width) & ones(width);
  }
  return (uint64_t)v & ones(width);
}

static uint64_t clamp_u(u128 v, int width, int *sat) {
  if (v > ones(width)) {
    *sat = 1;
    return ones(width);
  }
  return (uint64_t)v;
}

/* ==========================================================================
 * Enables
 * ========================================================================== */

static int v0_bit(int lane, int j) { return (int)((*word(lane, j >> 6) >> (j & 63)) & 1); }

static int in_body(int lane, int j, int vstart, int vl) {
  int i = 4 * j + lane;
  return i >= vstart && i < vl;
}

static int enabled(int lane, int j, const lane_uop_t *u, int v0_is_data) {
  if (!in_body(lane, j, u->vstart, u->vl)) {
    return 0;
  }
  return u->vm || v0_is_data || v0_bit(lane, j);
}

/* ==========================================================================
 * ALU
 * ========================================================================== */

static uint64_t scalar_or(const lane_uop_t *u, uint64_t a_word, int width, int k) {
  return u->ascalar ? (u->scalar & ones(width)) : get(a_word, width, k);
}

static uint64_t alu_single(int op, int width, int vxrm, uint64_t a, uint64_t b, int v0,
                           int lane, int j, int *sat) {
  int64_t sa = sext(a, width), sb = sext(b, width);
  int sh = (int)(a & (uint64_t)(width - 1));
  s128 wide;
  switch (op) {
    case ALU_ADD: return (b + a) & ones(width);
    case ALU_SUB: return (b - a) & ones(width);
    case ALU_RSUB: return (a - b) & ones(width);
    case ALU_ADC: return (b + a + (uint64_t)v0) & ones(width);
    case ALU_SBC: return (b - a - (uint64_t)v0) & ones(width);
    case ALU_AND: return a & b;
    case ALU_OR: return a | b;
    case ALU_XOR: return a ^ b;
    case ALU_SLL: return (b << sh) & ones(width);
    case ALU_SRL: return b >> sh;
    case ALU_SRA: return (uint64_t)(sb >> sh) & ones(width);
    case ALU_MINU: return b < a ? b : a;
    case ALU_MIN: return sb < sa ? b : a;
    case ALU_MAXU: return b > a ? b : a;
    case ALU_MAX: return sb > sa ? b : a;
    case ALU_MERGE: return v0 ? a : b;
    case ALU_MV: return a;
    case ALU_ID: return (uint64_t)(4 * j + lane) & ones(width);
    case ALU_SADDU: return clamp_u((u128)b + a, width, sat);
    case ALU_SADD: return clamp_s((s128)sb + sa, width, sat);
    case ALU_SSUBU:
      if (a > b) {
        *sat = 1;
        return 0;
      }
      return b - a;
    case ALU_SSUB: return clamp_s((s128)sb - sa, width, sat);
    case ALU_AADDU: return (uint64_t)round_shift_u((u128)b + a, 1, vxrm) & ones(width);
    case ALU_AADD: return (uint64_t)round_shift_s((s128)sb + sa, 1, vxrm) & ones(width);
    case ALU_ASUBU:
      wide = (s128)b - (s128)a;
      return (uint64_t)round_shift_s(wide, 1, vxrm) & ones(width);
    case ALU_ASUB: return (uint64_t)round_shift_s((s128)sb - sa, 1, vxrm) & ones(width);
    case ALU_SSRL: return (uint64_t)round_shift_u(b, sh, vxrm) & ones(width);
    case ALU_SSRA: return (uint64_t)round_shift_s(sb, sh, vxrm) & ones(width);
    case ALU_DIVU: return a == 0 ? ones(width) : b / a;
    case ALU_REMU: return a == 0 ? b : b % a;
    case ALU_DIV:
      if (a == 0) {
        return ones(width);
      }
      if (sb == smin(width) && sa == -1) {
        return b;
      }
      return (uint64_t)(sb / sa) & ones(width);
    case ALU_REM:
      if (a == 0) {
        return b;
      }
      if (sb == smin(width) && sa == -1) {
        return 0;
      }
      return (uint64_t)(sb % sa) & ones(width);
    default: return 0;
  }
}

static int compare(int op, int width, uint64_t a, uint64_t b) {
  int64_t sa = sext(a, width), sb = sext(b, width);
  switch (op) {
    case ALU_SEQ: return b == a;
    case ALU_SNE: return b != a;
    case ALU_SLTU: return b < a;
    case ALU_SLT: return sb < sa;
    case ALU_SLEU: return b <= a;
    case ALU_SLE: return sb <= sa;
    case ALU_SGTU: return b > a;
    default: return sb > sa;
  }
}

static uint64_t red_step(int op, int width, uint64_t acc, uint64_t x) {
  switch (op) {
    case ALU_REDAND: return acc & x;
    case ALU_REDOR: return acc | x;
    case ALU_REDXOR: return acc ^ x;
    case ALU_REDMINU: return x < acc ? x : acc;
    case ALU_REDMIN: return sext(x, width) < sext(acc, width) ? x : acc;
    case ALU_REDMAXU: return x > acc ? x : acc;
    case ALU_REDMAX: return sext(x, width) > sext(acc, width) ? x : acc;
    default: return (acc + x) & ones(width);
  }
}

/* Applies one ALU micro-operation to all four lanes and returns its vxsat. */
int ref_alu(const lane_uop_t *u) {
  int lane, k, width = bits_of(u->sew), sat = 0;
  int op = u->op;
  for (lane = 0; lane < 4; lane++) {
    uint64_t a = *word(lane, u->vs1), b = *word(lane, u->vs2), c = *word(lane, u->vd);
    uint64_t out = c;
    if (u->ascalar) {
      a = 0;
      for (k = 0; k < 64 / width; k++) {
        a = put(a, width, k, u->scalar);
      }
    }
    if ((op >= ALU_SEQ && op <= ALU_SGT) || op == ALU_MADC || op == ALU_MSBC) {
      /* Mask result: one bit per element at lane-local index midx + k. */
      for (k = 0; k < 64 / width; k++) {
        int j = u->midx + k, bit;
        uint64_t ea = get(a, width, k), eb = get(b, width, k);
        int carry_in = (u->vm) ? 0 : v0_bit(lane, j);
        if (!enabled(lane, j, u, op == ALU_MADC || op == ALU_MSBC)) {
          continue;
        }
        if (op == ALU_MADC) {
          bit = (int)((((u128)eb + ea + (uint64_t)carry_in) >> width) & 1);
        } else if (op == ALU_MSBC) {
          bit = (u128)eb < (u128)ea + (uint64_t)carry_in;
        } else {
          bit = compare(op, width, ea, eb);
        }
        out = (out & ~(1ull << (j & 63))) | ((uint64_t)bit << (j & 63));
      }
    } else if (op >= ALU_MAND && op <= ALU_MXNOR) {
      for (k = 0; k < 64; k++) {
        int j = u->midx + k;
        uint64_t x = (b >> k) & 1, y = (a >> k) & 1, r;
        if (!in_body(lane, j, u->vstart, u->vl)) {
          continue;
        }
        switch (op) {
          case ALU_MAND: r = x & y; break;
          case ALU_MNAND: r = !(x & y); break;
          case ALU_MANDN: r = x & !y; break;
          case ALU_MXOR: r = x ^ y; break;
          case ALU_MOR: r = x | y; break;
          case ALU_MNOR: r = !(x | y); break;
          case ALU_MORN: r = x | !y; break;
          default: r = !(x ^ y); break;
        }
        out = (out & ~(1ull << k)) | (r << k);
      }
    } else if (op >= ALU_REDSUM && op <= ALU_WREDSUM) {
      int wide = (op == ALU_WREDSUMU || op == ALU_WREDSUM);
      int rw = wide ? 2 * width : width;
      int n = wide ? 32 / width : 64 / width;
      int rop = wide ? ALU_REDSUM : op;
      if (u->first && lane == 0) {
        red_total = get(*word(0, u->vs1), rw, 0);
      }
      for (k = 0; k < n; k++) {
        int j = u->midx + k;
        uint64_t x = get(b, width, wide ? u->part * n + k : k);
        if (!enabled(lane, j, u, 0)) {
          continue;
        }
        if (op == ALU_WREDSUM) {
          x = (uint64_t)sext(x, width) & ones(rw);
        }
        red_total = red_step(rop, rw, red_total, x);
      }
      continue;
    } else if (op == ALU_NSRL || op == ALU_NSRA || op == ALU_NCLIPU || op == ALU_NCLIP) {
      int n = 32 / width, ww = 2 * width;
      for (k = 0; k < n; k++) {
        int j = u->midx + k, sh;
        uint64_t wb = get(b, ww, k), r;
        int slot = u->part * n + k;
        sh = (int)(get(a, width, slot) & (uint64_t)(ww - 1));
        if (!enabled(lane, j, u, 0)) {
          continue;
        }
        switch (op) {
          case ALU_NSRL: r = (wb >> sh) & ones(width); break;
          case ALU_NSRA: r = (uint64_t)(sext(wb, ww) >> sh) & ones(width); break;
          case ALU_NCLIPU: r = clamp_u(round_shift_u(wb, sh, u->vxrm), width, &sat); break;
          default: r = clamp_s(round_shift_s(sext(wb, ww), sh, u->vxrm), width, &sat); break;
        }
        out = put(out, width, slot, r);
      }
    } else if (op >= ALU_WADDU && op <= ALU_WSUBW) {
      int n = 32 / width, ww = 2 * width, sgn = (op == ALU_WADD || op == ALU_WSUB ||
                                                op == ALU_WADDW || op == ALU_WSUBW);
      int wide_b = (op >= ALU_WADDUW);
      for (k = 0; k < n; k++) {
        int j = u->midx + k;
        uint64_t xa = get(a, width, u->part * n + k), xb, r;
        xa = sgn ? (uint64_t)sext(xa, width) & ones(ww) : xa;
        if (wide_b) {
          xb = get(b, ww, k);
        } else {
          xb = get(b, width, u->part * n + k);
          xb = sgn ? (uint64_t)sext(xb, width) & ones(ww) : xb;
        }
        if (!enabled(lane, j, u, 0)) {
          continue;
        }
        if (op == ALU_WADDU || op == ALU_WADD || op == ALU_WADDUW || op == ALU_WADDW) {
          r = (xb + xa) & ones(ww);
        } else {
          r = (xb - xa) & ones(ww);
        }
        out = put(out, ww, k, r);
      }
    } else if (op >= ALU_ZEXT2 && op <= ALU_SEXT8) {
      int f = (op == ALU_ZEXT2 || op == ALU_SEXT2) ? 2 : (op == ALU_ZEXT4 || op == ALU_SEXT4) ? 4 : 8;
      int sw = width / f, n = 64 / width;
      for (k = 0; k < n; k++) {
        int j = u->midx + k;
        uint64_t x = get(b, sw, u->part * n + k);
        if (!enabled(lane, j, u, 0)) {
          continue;
        }
        if (op >= ALU_SEXT2) {
          x = (uint64_t)sext(x, sw) & ones(width);
        }
        out = put(out, width, k, x);
      }
    } else {
      for (k = 0; k < 64 / width; k++) {
        int j = u->midx + k, s = 0;
        int v0_data = (op == ALU_ADC || op == ALU_SBC || op == ALU_MERGE);
        uint64_t r;
        if (!enabled(lane, j, u, v0_data)) {
          continue;
        }
        r = alu_single(op, width, u->vxrm, get(a, width, k), get(b, width, k),
                       v0_bit(lane, j), lane, j, &s);
        sat |= s;
        out = put(out, width, k, r);
      }
    }
    *word(lane, u->vd) = out;
  }
  return sat;
}

/* ==========================================================================
 * MAC
 * ========================================================================== */

static s128 product(int op, int width, uint64_t a, uint64_t b) {
  int a_signed = !(op == MAC_MULHU || op == MAC_MULHSU || op == MAC_WMULU || op == MAC_WMULSU ||
                   op == MAC_WMACCU || op == MAC_WMACCUS);
  int b_signed = !(op == MAC_MULHU || op == MAC_WMULU || op == MAC_WMACCU || op == MAC_WMACCSU);
  s128 x = a_signed ? (s128)sext(a, width) : (s128)a;
  s128 y = b_signed ? (s128)sext(b, width) : (s128)b;
  return x * y;
}

int ref_mac(const lane_uop_t *u) {
  int lane, k, width = bits_of(u->sew), sat = 0, op = u->op;
  int wide = (op >= MAC_WMULU && op <= MAC_WMACCUS);
  for (lane = 0; lane < 4; lane++) {
    uint64_t a = *word(lane, u->vs1), b = *word(lane, u->vs2);
    uint64_t c = *word(lane, u->vd), d = *word(lane, u->vd | 1);
    uint64_t out0 = c, out1 = d;
    int n = 64 / width;
    for (k = 0; k < n; k++) {
      int j = u->midx + k;
      uint64_t ea = u->ascalar ? (u->scalar & ones(width)) : get(a, width, k);
      uint64_t eb = get(b, width, k), ec = get(c, width, k), r;
      s128 p;
      if (!enabled(lane, j, u, 0)) {
        continue;
      }
      if (wide) {
        int ww = 2 * width, half = k / (n / 2), slot = k % (n / 2);
        uint64_t acc = get(half ? d : c, ww, slot);
        p = product(op, width, ea, eb);
        r = (uint64_t)p & ones(ww);
        if (op >= MAC_WMACCU) {
          r = (acc + r) & ones(ww);
        }
        if (half) {
          out1 = put(out1, ww, slot, r);
        } else {
          out0 = put(out0, ww, slot, r);
        }
        continue;
      }
      switch (op) {
        case MAC_MUL: r = (uint64_t)product(op, width, ea, eb) & ones(width); break;
        case MAC_MULH:
        case MAC_MULHU:
        case MAC_MULHSU: r = (uint64_t)(product(op, width, ea, eb) >> width) & ones(width); break;
        case MAC_MACC: r = (ec + (uint64_t)product(op, width, ea, eb)) & ones(width); break;
        case MAC_NMSAC: r = (ec - (uint64_t)product(op, width, ea, eb)) & ones(width); break;
        case MAC_MADD: r = (eb + (uint64_t)product(op, width, ea, ec)) & ones(width); break;
        case MAC_NMSUB: r = (eb - (uint64_t)product(op, width, ea, ec)) & ones(width); break;
        default:
          p = round_shift_s(product(op, width, ea, eb), width - 1, u->vxrm);
          r = clamp_s(p, width, &sat);
          break;
      }
      out0 = put(out0, width, k, r);
    }
    *word(lane, u->vd) = out0;
    if (wide) {
      *word(lane, u->vd | 1) = out1;
    }
  }
  return sat;
}

/* ==========================================================================
 * Cross-lane operations
 * ========================================================================== */

/* Element e of a group at EEW sew: logical lane e mod 4, slot e / 4. */
static uint64_t group_elem(const uint64_t g[4], int sew, int e) {
  return get(g[e & 3], bits_of(sew), e >> 2);
}

static void group_put(uint64_t g[4], int sew, int e, uint64_t v) {
  g[e & 3] = put(g[e & 3], bits_of(sew), e >> 2, v);
}

static void read_group(int addr, uint64_t g[4]) {
  int lane;
  for (lane = 0; lane < 4; lane++) {
    g[lane] = *word(lane, addr);
  }
}

static int xl_enabled(const xl_uop_t *u, int lane, int j) {
  int i = 4 * j + lane;
  if (i < u->vstart || i >= u->vl) {
    return 0;
  }
  return u->vm || v0_bit(lane, j);
}

static uint64_t mask_source_bit(const xl_uop_t *u, int i) {
  int lane = i & 3, j = i >> 2;
  return (*word(lane, (u->vs2 & ~1) | (j >> 6)) >> (j & 63)) & 1;
}

int ref_xl(const xl_uop_t *u, uint64_t *result) {
  uint64_t src1[4], src2[4], old[4], out[4];
  int e, lane, k, width = bits_of(u->sew), elems = 256 / width;
  *result = 0;
  switch (u->op) {
    case XL_SLIDE:
      read_group(u->vs1, src1);
      read_group(u->vs2, src2);
      read_group(u->vd, old);
      memcpy(out, old, sizeof(out));
      for (e = 0; e < elems; e++) {
        int w = e + u->shift, lane_e = e & 3, j = u->midx + (e >> 2);
        uint64_t v;
        if (w < elems) {
          v = u->s1v ? group_elem(src1, u->sew, w) : 0;
        } else {
          v = u->s2v ? group_elem(src2, u->sew, w - elems) : 0;
        }
        if (u->ins && e == u->ins_pos) {
          v = u->scalar & ones(width);
        }
        if (xl_enabled(u, lane_e, j)) {
          group_put(out, u->sew, e, v);
        }
      }
      break;
    case XL_RESHUF: {
      /* Bytes of the group in architectural order, from and to either an
       * element layout or the mask layout (bit b in lane b mod 4, bit b / 4). */
      uint8_t bytes[32];
      int bytes_from = 1 << u->sew, bytes_to = 1 << u->sew_to, byte, bit;
      read_group(u->vs1, src1);
      for (byte = 0; byte < 32; byte++) {
        if (u->mask) {
          bytes[byte] = 0;
          for (bit = 0; bit < 8; bit++) {
            int b = 8 * byte + bit;
            bytes[byte] |= (uint8_t)(((src1[b & 3] >> (b >> 2)) & 1) << bit);
          }
        } else {
          bytes[byte] =
              (uint8_t)(group_elem(src1, u->sew, byte / bytes_from) >> (8 * (byte % bytes_from)));
        }
      }
      memset(out, 0, sizeof(out));
      for (byte = 0; byte < 32; byte++) {
        if (u->mask_to) {
          for (bit = 0; bit < 8; bit++) {
            int b = 8 * byte + bit;
            out[b & 3] |= (uint64_t)((bytes[byte] >> bit) & 1) << (b >> 2);
          }
        } else {
          int e_to = byte / bytes_to, shift = 8 * (byte % bytes_to);
          uint64_t cur = group_elem(out, u->sew_to, e_to);
          cur |= (uint64_t)bytes[byte] << shift;
          group_put(out, u->sew_to, e_to, cur);
        }
      }
      break;
    }
    case XL_MVXS:
      *result = (uint64_t)sext(get(*word(0, u->vs2), width, 0), width);
      return 0;
    case XL_CPOP:
    case XL_FIRST: {
      uint64_t count = 0;
      int first = -1, i;
      for (i = 0; i < 512; i++) {
        if (xl_enabled(u, i & 3, i >> 2) && mask_source_bit(u, i)) {
          count++;
          if (first < 0) {
            first = i;
          }
        }
      }
      *result = (u->op == XL_CPOP) ? count : (uint64_t)(int64_t)first;
      return 0;
    }
    case XL_MSBF:
    case XL_MSIF:
    case XL_MSOF: {
      int first = -1, i, w;
      for (i = 0; i < 512; i++) {
        if (xl_enabled(u, i & 3, i >> 2) && mask_source_bit(u, i)) {
          first = i;
          break;
        }
      }
      for (i = 0; i < 512; i++) {
        int lane_i = i & 3, j = i >> 2, bit;
        uint64_t *dst = word(lane_i, (u->vd & ~1) | (j >> 6));
        if (!xl_enabled(u, lane_i, j)) {
          continue;
        }
        if (u->op == XL_MSBF) {
          bit = first < 0 || i < first;
        } else if (u->op == XL_MSIF) {
          bit = first < 0 || i <= first;
        } else {
          bit = i == first;
        }
        w = j & 63;
        *dst = (*dst & ~(1ull << w)) | ((uint64_t)bit << w);
      }
      return 0;
    }
    case XL_IOTA: {
      int n = 64 / width;
      if (u->first) {
        iota_count = 0;
      }
      read_group(u->vd, old);
      memcpy(out, old, sizeof(out));
      for (k = 0; k < n; k++) {
        for (lane = 0; lane < 4; lane++) {
          int j = u->midx + k;
          uint64_t bit = (*word(lane, (u->vs2 & ~1) | (j >> 6)) >> (j & 63)) & 1;
          if (!xl_enabled(u, lane, j)) {
            continue;
          }
          out[lane] = put(out[lane], width, k, iota_count & ones(width));
          iota_count += bit;
        }
      }
      break;
    }
    case XL_COPY:
      slice[(u->scalar >> 4) & 7][u->vd & 63] = slice[u->scalar & 7][u->vd & 63];
      return 0;
    default:
      /* Final reduction step: element 0 of vd takes the total. */
      *word(0, u->vd) = put(*word(0, u->vd), width, 0, red_total);
      return 0;
  }
  for (lane = 0; lane < 4; lane++) {
    *word(lane, u->vd) = out[lane];
  }
  return 0;
}

/* ==========================================================================
 * Lane health monitor
 * ========================================================================== */

/* Whole-slice copy between physical slots, as a fence does before the map
 * switch. */
void ref_copy(int from, int to) { memcpy(slice[to], slice[from], sizeof(slice[to])); }

/* Result of a test pattern: one micro-operation on lane 0 with vs2 = A, vs1
 * = B, old vd = C, its odd partner = D and v0 = MASK, every element in the
 * body, the first and last word of its instruction at mask index 0. The
 * lane state is set aside meanwhile, because a test leaves no trace in it.
 * Returns the saturation flag. */
/* A reduction test runs two words of one reduction with the same operands,
 * the first with the seed. The compared word holds, per element slot at the
 * accumulator width, the second word's masked operand plus the partial
 * result after the first (sums), minus it (minimum and maximum), or minus
 * it and one (AND, OR, XOR); slots that are not enabled keep C. */
static uint64_t red_identity(int op, int width) {
  switch (op) {
    case ALU_REDAND:
    case ALU_REDMINU: return ones(width);
    case ALU_REDMIN: return (uint64_t)smax(width);
    case ALU_REDMAX: return (uint64_t)smin(width) & ones(width);
    default: return 0;
  }
}

static uint64_t red_test(int op, int sew, int part, int lane, int en, const uint64_t operand[4]) {
  int wide = (op == ALU_WREDSUMU || op == ALU_WREDSUM), width = bits_of(sew);
  int rw = wide ? 2 * width : width, n = 64 / rw, rop = wide ? ALU_REDSUM : op, k;
  uint64_t out = operand[2];
  for (k = 0; k < n; k++) {
    uint64_t x, base, acc, push;
    if (wide) {
      x = get(operand[0], width, part * n + k);
      if (op == ALU_WREDSUM) {
        x = (uint64_t)sext(x, width) & ones(rw);
      }
    } else {
      x = get(operand[0], rw, k);
    }
    if (!((en >> k) & 1)) {
      x = red_identity(rop, rw);
    }
    base = (k == 0 && lane == 0) ? get(operand[1], rw, 0) : red_identity(rop, rw);
    acc = red_step(rop, rw, base, x);
    if (rop == ALU_REDSUM) {
      push = x + acc;
    } else if (rop >= ALU_REDMINU) {
      push = x - acc;
    } else {
      push = x - acc - 1;
    }
    if ((en >> k) & 1) {
      out = put(out, rw, k, push & ones(rw));
    }
  }
  return out;
}

/* A pattern runs as one word of a micro-operation at lane LANE and mask
 * index MIDX, with the body LO to HI of the position word, or word 0 of
 * lane 0 with the whole body when the pattern has none. EN holds the
 * element enables, which lie in the body and equal it where v0 is data. */
int ref_test_at(uint64_t ctrl, uint64_t position, const uint64_t operand[4], uint64_t result[2]) {
  static uint64_t saved[5][64];
  int saved_map[4], lane, sat, k;
  uint64_t saved_red = red_total, saved_iota = iota_count;
  int op = (int)(ctrl & 0x7f), mac = (int)((ctrl >> 7) & 1);
  int has_f = (int)((ctrl >> 21) & 1);
  int en = has_f ? (int)(position & 0xff) : 0xff;
  int vm = has_f ? (int)((position >> 8) & 1) : 0;
  int midx = has_f ? (int)((position >> 9) & 0x7f) : 0;
  int at = has_f ? (int)((position >> 16) & 3) : 0;
  int lo = has_f ? (int)((position >> 18) & 0x7f) : 0;
  int hi = has_f ? (int)((position >> 25) & 0x7f) : 64;
  int narrow = !mac && (op == ALU_NSRL || op == ALU_NSRA || op == ALU_NCLIPU || op == ALU_NCLIP);
  int wide = mac && op >= MAC_WMULU && op <= MAC_WMACCUS;
  int v0_data = !mac && (op == ALU_ADC || op == ALU_SBC || op == ALU_MADC || op == ALU_MSBC ||
                         op == ALU_MERGE);
  uint64_t v0_window = v0_data ? (ctrl >> 24) & 0xff : (uint64_t)en;
  lane_uop_t u;

  if (!mac && op >= ALU_REDSUM && op <= ALU_WREDSUM) {
    result[0] = red_test(op, (int)((ctrl >> 8) & 3), (int)((ctrl >> 18) & 1), at, en, operand);
    result[1] = 0;
    return 0;
  }

  memcpy(saved, slice, sizeof(saved));
  memcpy(saved_map, lane_map, sizeof(saved_map));
  memset(slice, 0, sizeof(slice));
  for (lane = 0; lane < 4; lane++) {
    lane_map[lane] = lane;
  }

  /* v0 holds the window at the mask index; an operation that does not read
   * v0 as data takes its enables from it. */
  for (k = 0; k < 8; k++) {
    int j = midx + k;
    if (j < 128 && ((v0_window >> k) & 1)) {
      slice[at][j >> 6] |= 1ull << (j & 63);
    }
  }
  slice[at][2] = operand[0];
  slice[at][4] = operand[1];
  slice[at][6] = operand[2];
  slice[at][7] = operand[3];

  /* A narrowing test puts its narrow elements in the upper half of the word
   * whatever its part, and keeps the low half of C. An element that is not
   * enabled keeps its place in the upper half of C, so an even part runs on
   * C with its halves swapped. */
  if (narrow && (((ctrl >> 18) & 1) == 0)) {
    slice[at][6] = (operand[2] >> 32) | (operand[2] << 32);
  }

  memset(&u, 0, sizeof(u));
  u.op = op;
  u.sew = (int)((ctrl >> 8) & 3);
  u.vxrm = (int)((ctrl >> 10) & 3);
  u.part = (int)((ctrl >> 18) & 7);
  u.vs2 = 2;
  u.vs1 = 4;
  u.vd = 6;
  u.first = 1;
  u.last = 1;
  u.midx = midx;
  u.vm = v0_data ? vm : 0;
  if (hi > lo) {
    u.vstart = 4 * (midx + lo) + at;
    u.vl = 4 * (midx + hi - 1) + at + 1;
  }
  sat = mac ? ref_mac(&u) : ref_alu(&u);
  result[0] = slice[at][6];
  result[1] = wide ? slice[at][7] : 0;

  if (narrow && (u.part & 1) == 0) {
    result[0] = (result[0] << 32) | (operand[2] & 0xffffffffull);
  }

  memcpy(slice, saved, sizeof(saved));
  memcpy(lane_map, saved_map, sizeof(saved_map));
  red_total = saved_red;
  iota_count = saved_iota;
  return sat;
}

int ref_test(uint64_t ctrl, const uint64_t operand[4], uint64_t result[2]) {
  return ref_test_at(ctrl & ~(1ull << 21), 0, operand, result);
}
