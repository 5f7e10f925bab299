// ============================================================================
// nk_lhm.vh : lane health monitor registers, records and test bus
// ============================================================================

// ---------------------------------------------------------------- geometry
localparam NK_LHM_SLOTS       = 5;
localparam NK_LHM_TILE_W      = 4;
localparam NK_LHM_SLOT_W      = 3;
localparam NK_LHM_LANE_W      = 7;
localparam NK_LHM_MAP_W       = 12;
localparam NK_LHM_STEP_W      = 4;
localparam NK_LHM_TEMP_W      = 8;
localparam NK_LHM_TICK_W      = 32;
localparam NK_LHM_EXP_W       = 5;
localparam NK_LHM_DEXP_W      = 3;
localparam NK_LHM_CLEAN_W     = 4;
localparam NK_LHM_PIDX_W      = 8;
localparam NK_LHM_REPO_WORDS  = 512;
localparam NK_LHM_PADDR_W     = 9;
localparam NK_LHM_HIST_DEPTH  = 256;
localparam NK_LHM_HIST_PTR_W  = 8;
localparam NK_LHM_HIST_CNT_W  = 9;
localparam NK_LHM_RING_W      = 24;
localparam NK_LHM_TAGS        = 4;
localparam NK_LHM_TAG_W       = 2;
localparam NK_LHM_FAIL_RESERVE = 2;
localparam [11:0] NK_LHM_MAP_IDENTITY = 12'b011_010_001_000;

// ---------------------------------------------------------------- register offsets
localparam [15:0] NK_LR_CTRL         = 16'h8000;
localparam [15:0] NK_LR_STATUS       = 16'h8004;
localparam [15:0] NK_LR_PAT_COUNT    = 16'h8008;
localparam [15:0] NK_LR_TICK         = 16'h800c;
localparam [15:0] NK_LR_INTERVAL     = 16'h8010;
localparam [15:0] NK_LR_DEPTH        = 16'h8014;
localparam [15:0] NK_LR_CLEAN        = 16'h8018;
localparam [15:0] NK_LR_IDLE         = 16'h801c;
localparam [15:0] NK_LR_TIMEOUT      = 16'h8020;
localparam [15:0] NK_LR_STEPS        = 16'h8024;
localparam [15:0] NK_LR_TILE_EN      = 16'h8028;
localparam [15:0] NK_LR_VISITS       = 16'h802c;
localparam [15:0] NK_LR_SKIPS        = 16'h8030;
localparam [15:0] NK_LR_UNTESTED     = 16'h8034;
localparam [15:0] NK_LR_REPO_STATUS  = 16'h8038;
localparam [15:0] NK_LR_LANE_CFG     = 16'h8040;
localparam [15:0] NK_LR_HIST_CTRL    = 16'h8080;
localparam [15:0] NK_LR_HIST_STATUS  = 16'h8084;
localparam [15:0] NK_LR_HIST_BASE_LO = 16'h8088;
localparam [15:0] NK_LR_HIST_BASE_HI = 16'h808c;
localparam [15:0] NK_LR_HIST_SIZE    = 16'h8090;
localparam [15:0] NK_LR_HIST_WRPTR   = 16'h8094;
localparam [15:0] NK_LR_HIST_RDPTR   = 16'h8098;
localparam [15:0] NK_LR_HIST_DROP    = 16'h809c;
localparam [15:0] NK_LR_UT_LANES     = 16'h80a0;
localparam [15:0] NK_LR_REPO         = 16'h9000;
localparam [15:0] NK_LR_LANE_INFO    = 16'ha000;

// ---------------------------------------------------------------- register reset values
localparam [15:0] NK_LR_RST_TICK     = 16'h03ff;
localparam [4:0]  NK_LR_RST_IVL_MIN  = 5'd4;
localparam [4:0]  NK_LR_RST_IVL_MAX  = 5'd16;
localparam [2:0]  NK_LR_RST_DEP_MIN  = 3'd0;
localparam [2:0]  NK_LR_RST_DEP_MAX  = 3'd3;
localparam [3:0]  NK_LR_RST_CLEAN    = 4'd4;
localparam [7:0]  NK_LR_RST_IDLE     = 8'd16;
localparam [15:0] NK_LR_RST_TIMEOUT  = 16'h0400;
localparam [2:0]  NK_LR_RST_UT_VISITS = 3'd4;

// ---------------------------------------------------------------- CTRL and REPO_STATUS bits
localparam NK_LCTRL_TEST_EN   = 0;
localparam NK_LCTRL_UT_IE     = 1;
localparam NK_RS_CHECKING     = 0;
localparam NK_RS_OK           = 1;
localparam NK_RS_MISMATCH     = 2;
localparam NK_RS_REFUSED      = 3;
localparam NK_RS_INDEX_LSB    = 8;
localparam NK_RS_ADDR_LSB     = 16;

// ---------------------------------------------------------------- LANE_CFG fields
localparam NK_LC_MAP_LSB      = 0;
localparam NK_LC_FENCED_LSB   = 16;
localparam NK_LC_UNUSABLE_LSB = 21;
localparam NK_LC_WORN_LSB     = 26;

// ---------------------------------------------------------------- lane record
localparam NK_LREC_LAST_LSB   = 0;
localparam NK_LREC_IVL_LSB    = 32;
localparam NK_LREC_DEP_LSB    = 37;
localparam NK_LREC_CLEAN_LSB  = 40;
localparam NK_LREC_PIDX_LSB   = 44;
localparam NK_LREC_PADDR_LSB  = 52;
localparam NK_LREC_SKIP_LSB   = 61;
localparam NK_LREC_SKIP_W     = 3;
localparam NK_LREC_W          = 64;
localparam NK_LREC_DEPTH      = 128;

// ---------------------------------------------------------------- pattern control word
localparam NK_PAT_HAS_A       = 12;
localparam NK_PAT_HAS_B       = 13;
localparam NK_PAT_HAS_C       = 14;
localparam NK_PAT_HAS_D       = 15;
localparam NK_PAT_HAS_E1      = 16;
localparam NK_PAT_HAS_F       = 21;
localparam NK_PAT_INDEX_LSB   = 32;
localparam NK_PAT_COUNT_LSB   = 40;
localparam NK_PAT_SEED_LSB    = 48;
localparam NK_PAT_SEED_W      = 16;

// ---------------------------------------------------------------- test bus
localparam NK_TST_CMD_W       = 2;
localparam [1:0] NK_TST_WORD  = 2'd0;
localparam [1:0] NK_TST_ARM   = 2'd1;
localparam [1:0] NK_TST_ABORT = 2'd2;

localparam NK_TST_WCODE_W     = 3;
localparam [2:0] NK_TW_CTRL   = 3'd0;
localparam [2:0] NK_TW_A      = 3'd1;
localparam [2:0] NK_TW_B      = 3'd2;
localparam [2:0] NK_TW_C      = 3'd3;
localparam [2:0] NK_TW_D      = 3'd4;
localparam [2:0] NK_TW_E0     = 3'd5;
localparam [2:0] NK_TW_E1     = 3'd6;
localparam [2:0] NK_TW_F      = 3'd7;

localparam NK_TST_RES_W       = 2;
localparam [1:0] NK_TST_PASS  = 2'd0;
localparam [1:0] NK_TST_FAIL  = 2'd1;
localparam [1:0] NK_TST_ABORTED = 2'd2;

// ---------------------------------------------------------------- history entry, word 1
localparam NK_HE_TILE_LSB     = 0;
localparam NK_HE_SLOT_LSB     = 4;
localparam NK_HE_FAIL         = 7;
localparam NK_HE_PIDX_LSB     = 8;
localparam NK_HE_STEP_LSB     = 16;
localparam NK_HE_RETEST       = 20;
localparam NK_HE_UNTESTED     = 21;
localparam NK_HE_TEMP_LSB     = 24;
localparam NK_HE_DROP_LSB     = 32;
localparam NK_HE_DROP_W       = 16;
localparam NK_HE_W            = 128;

// ---------------------------------------------------------------- interrupt pulses
localparam NK_LHM_IRQ_FENCED    = 0;
localparam NK_LHM_IRQ_EXHAUSTED = 1;
localparam NK_LHM_IRQ_HIST      = 2;
localparam NK_LHM_IRQ_SPARE_BAD = 3;
localparam NK_LHM_IRQ_UNTESTED  = 4;
localparam NK_LHM_IRQS          = 5;

// ---------------------------------------------------------------- visit outcomes
localparam [1:0] NK_VO_CLEAN  = 2'd0;
localparam [1:0] NK_VO_FAIL   = 2'd1;
localparam [1:0] NK_VO_SKIP   = 2'd2;
localparam [1:0] NK_VO_RETEST = 2'd3;
