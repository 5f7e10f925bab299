/* ==========================================================================
 * svc_share_axi.S : the share program in the AXI scenario
 * ========================================================================== */
#define SHARE_AXI 1
#include "svc_share_bank.S"
