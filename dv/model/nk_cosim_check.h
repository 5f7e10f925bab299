/* ==========================================================================
 * nk_cosim_check.h : the DPI comparison path driven by a second model
 * ========================================================================== */
#ifndef NK_COSIM_CHECK_H
#define NK_COSIM_CHECK_H

#include "nk_model.h"

int nk_cosim_check(const char *elf, uint32_t seed, uint64_t max_cycles);

#endif
