/* ==========================================================================
 * svc_latency_dram.S : the victim latency program with DRAM reads
 * ========================================================================== */
#define LATENCY_DRAM 1
#include "svc_latency.S"
