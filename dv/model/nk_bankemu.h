/* ==========================================================================
 * nk_bankemu.h : late bank events for the standalone simulator
 * ========================================================================== */
#ifndef NK_BANKEMU_H
#define NK_BANKEMU_H

#include "nk_model.h"

void nk_bankemu_init(uint32_t seed);
void nk_bankemu_collect(nk_model_t *m, uint64_t now);
void nk_bankemu_perform(nk_model_t *m, uint64_t now);
int  nk_bankemu_must_wait(nk_model_t *m, int hart);
int  nk_bankemu_idle(void);
int  nk_bankemu_compare(nk_model_t *m);

#endif
