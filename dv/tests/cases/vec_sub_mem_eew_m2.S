/* ==========================================================================
 * vec_sub_mem_eew_m2.S : vector accesses at an EEW other than SEW, LMUL 2
 * ========================================================================== */
#define EEW_M2 1
#include "vec_sub_mem_eew.S"
