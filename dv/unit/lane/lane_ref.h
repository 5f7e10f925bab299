/* ==========================================================================
 * lane_ref.h : lane array reference model, shared definitions
 * ========================================================================== */

#ifndef LANE_REF_H
#define LANE_REF_H

#include <stdint.h>

/* ---------------------------------------------------------------- element widths */
enum { SEW8 = 0, SEW16 = 1, SEW32 = 2, SEW64 = 3 };
enum { RNU = 0, RNE = 1, RDN = 2, ROD = 3 };

/* ---------------------------------------------------------------- ALU operations */
enum {
  ALU_ADD = 0, ALU_SUB = 1, ALU_RSUB = 2, ALU_ADC = 3, ALU_SBC = 4, ALU_MADC = 5,
  ALU_MSBC = 6, ALU_AND = 7, ALU_OR = 8, ALU_XOR = 9, ALU_SLL = 10, ALU_SRL = 11,
  ALU_SRA = 12, ALU_MINU = 13, ALU_MIN = 14, ALU_MAXU = 15, ALU_MAX = 16, ALU_MERGE = 17,
  ALU_MV = 18, ALU_ID = 19, ALU_SEQ = 20, ALU_SNE = 21, ALU_SLTU = 22, ALU_SLT = 23,
  ALU_SLEU = 24, ALU_SLE = 25, ALU_SGTU = 26, ALU_SGT = 27, ALU_WADDU = 28, ALU_WADD = 29,
  ALU_WSUBU = 30, ALU_WSUB = 31, ALU_WADDUW = 32, ALU_WADDW = 33, ALU_WSUBUW = 34,
  ALU_WSUBW = 35, ALU_ZEXT2 = 36, ALU_ZEXT4 = 37, ALU_ZEXT8 = 38, ALU_SEXT2 = 39,
  ALU_SEXT4 = 40, ALU_SEXT8 = 41, ALU_NSRL = 42, ALU_NSRA = 43, ALU_SADDU = 44,
  ALU_SADD = 45, ALU_SSUBU = 46, ALU_SSUB = 47, ALU_AADDU = 48, ALU_AADD = 49,
  ALU_ASUBU = 50, ALU_ASUB = 51, ALU_SSRL = 52, ALU_SSRA = 53, ALU_NCLIPU = 54,
  ALU_NCLIP = 55, ALU_DIVU = 56, ALU_DIV = 57, ALU_REMU = 58, ALU_REM = 59,
  ALU_MAND = 64, ALU_MNAND = 65, ALU_MANDN = 66, ALU_MXOR = 67, ALU_MOR = 68,
  ALU_MNOR = 69, ALU_MORN = 70, ALU_MXNOR = 71, ALU_REDSUM = 80, ALU_REDAND = 81,
  ALU_REDOR = 82, ALU_REDXOR = 83, ALU_REDMINU = 84, ALU_REDMIN = 85, ALU_REDMAXU = 86,
  ALU_REDMAX = 87, ALU_WREDSUMU = 88, ALU_WREDSUM = 89
};

/* ---------------------------------------------------------------- MAC operations */
enum {
  MAC_MUL = 0, MAC_MULH = 1, MAC_MULHU = 2, MAC_MULHSU = 3, MAC_MACC = 4, MAC_NMSAC = 5,
  MAC_MADD = 6, MAC_NMSUB = 7, MAC_WMULU = 8, MAC_WMUL = 9, MAC_WMULSU = 10,
  MAC_WMACCU = 11, MAC_WMACC = 12, MAC_WMACCSU = 13, MAC_WMACCUS = 14, MAC_SMUL = 15
};

/* ---------------------------------------------------------------- cross-lane operations */
enum {
  XL_SLIDE = 0, XL_RESHUF = 1, XL_MVXS = 2, XL_CPOP = 3, XL_FIRST = 4, XL_MSBF = 5,
  XL_MSIF = 6, XL_MSOF = 7, XL_IOTA = 8, XL_COPY = 9, XL_REDSUM = 16
};

/* ---------------------------------------------------------------- micro-operations */
typedef struct {
  int op, sew, vxrm, tag, vd, vs1, vs2, ascalar, vm, part, first, last, midx, vstart, vl;
  uint64_t scalar;
} lane_uop_t;

typedef struct {
  int op, sew, sew_to, tag, vd, vs1, vs2, s1v, s2v, vm, first, shift, ins, ins_pos, midx;
  int vstart, vl, mask, mask_to;
  uint64_t scalar;
} xl_uop_t;

/* ---------------------------------------------------------------- model */
void ref_reset(void);
void ref_set_map(const int map[4]);
void ref_write(int addr, const uint64_t data[4], const uint8_t be[4]);
uint64_t ref_word(int lane, int addr);
int ref_alu(const lane_uop_t *u);
int ref_mac(const lane_uop_t *u);
int ref_xl(const xl_uop_t *u, uint64_t *result);
void ref_copy(int from, int to);
int ref_test(uint64_t ctrl, const uint64_t operand[4], uint64_t result[2]);
int ref_test_at(uint64_t ctrl, uint64_t position, const uint64_t operand[4], uint64_t result[2]);

#endif
