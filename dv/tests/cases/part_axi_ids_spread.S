/* ==========================================================================
 * part_axi_ids_spread.S : ID exhaustion with partitions of 1, 3, 5, 7 tiles
 * ========================================================================== */
#define IDS_SPREAD 1
#include "part_axi_ids.S"
