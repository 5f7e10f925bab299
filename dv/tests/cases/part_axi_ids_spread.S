/* ==========================================================================
 * part_axi_ids_spread.S : ID exhaustion with partitions of 1, 3, 5, 7 tiles
 * ========================================================================== */

/* Partitions 0 and 1 share row 0, and partitions 2 and 3 row 2, all on VC
   level 0. Every quota is four IDs for each tile of its partition (4, 12,
   20 and 28) and every hart keeps more than four requests waiting, which is
   the case in which interface Section 12.3 expects partitions of one row and
   VC level to reach their quotas together. The testbench therefore expects
   all 64 IDs in use at once (cluster_plusargs.txt). */
#define IDS_SPREAD 1
#include "part_axi_ids.S"
