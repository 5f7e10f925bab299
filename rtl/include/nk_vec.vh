// ============================================================================
// nk_vec.vh : vector unit geometry
// ============================================================================

// ---------------------------------------------------------------- architecture
localparam NK_VLEN          = 512;
localparam NK_VLENB         = 64;
localparam NK_ELEN          = 64;
localparam NK_VREGS         = 32;
localparam NK_VL_W          = 10;

// ---------------------------------------------------------------- lanes
localparam NK_LANES         = 4;
localparam NK_LANE_SLOTS    = 5;
localparam NK_LANE_IDX_W    = 3;
localparam NK_SPARE_LANE    = 4;
localparam NK_LANE_W        = 64;
localparam NK_GROUP_W       = 256;

// ---------------------------------------------------------------- VRF slice
localparam NK_VRF_WORDS     = 64;
localparam NK_VRF_ADDR_W    = 6;
localparam NK_VRF_BANKS     = 8;
localparam NK_WORDS_PER_REG = 2;

// ---------------------------------------------------------------- vector queue
localparam NK_VQ_DEPTH      = 8;
localparam NK_VSTART_W      = 9;
