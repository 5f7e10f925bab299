/* ==========================================================================
 * part_axi_ids_even.S : ID exhaustion with a quota of 16 per partition
 * ========================================================================== */
#define IDS_EVEN 1
#include "part_axi_ids.S"
