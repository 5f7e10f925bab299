/* ==========================================================================
 * part_commit_posted.S : a commit inside a stream of posted stores
 * ========================================================================== */
#define POSTED_STREAM 1
#include "part_commit_stores.S"
