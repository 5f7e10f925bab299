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

// Two scratch words above the registers hold one register's words in a
// second layout while an overlapping instruction runs. Only the lanes and
// the cross-lane writes address them.
localparam NK_LN_ADDR_W     = 7;
localparam NK_LN_VRF_WORDS  = 66;

// ---------------------------------------------------------------- vector queue
localparam NK_VQ_DEPTH      = 8;
localparam NK_VSTART_W      = 9;

// ---------------------------------------------------------------- sequencer units
localparam [1:0] NK_VU_ALU       = 2'd0;
localparam [1:0] NK_VU_MAC       = 2'd1;
localparam [1:0] NK_VU_XL        = 2'd2;
localparam [1:0] NK_VU_LSU       = 2'd3;

// ---------------------------------------------------------------- instruction classes
localparam [3:0] NK_VC_SINGLE    = 4'd0;
localparam [3:0] NK_VC_WIDEN     = 4'd1;
localparam [3:0] NK_VC_WMAC      = 4'd2;
localparam [3:0] NK_VC_NARROW    = 4'd3;
localparam [3:0] NK_VC_EXT       = 4'd4;
localparam [3:0] NK_VC_MASKOUT   = 4'd5;
localparam [3:0] NK_VC_MASKLOG   = 4'd6;
localparam [3:0] NK_VC_RED       = 4'd7;
localparam [3:0] NK_VC_XSCALAR   = 4'd8;
localparam [3:0] NK_VC_MVSX      = 4'd9;
localparam [3:0] NK_VC_WHOLE     = 4'd10;
localparam [3:0] NK_VC_MEM       = 4'd11;
localparam [3:0] NK_VC_WIDEW     = 4'd12;
localparam [3:0] NK_VC_RESHUF    = 4'd13;
localparam [3:0] NK_VC_WRED      = 4'd14;
localparam [3:0] NK_VC_XLOP      = 4'd15;

// slide variants above the cross-lane operation code
localparam       NK_VOP_SLIDE_UP  = 5;
localparam       NK_VOP_SLIDE_ONE = 6;

// ---------------------------------------------------------------- register layouts
localparam [2:0] NK_VLAY_MASK    = 3'd4;
localparam [2:0] NK_VLAY_NONE    = 3'd7;

// ---------------------------------------------------------------- overlaps in two layouts
localparam NK_VOVL_W           = 3;
localparam [2:0] NK_VOVL_NONE  = 3'd0;
localparam [2:0] NK_VOVL_WIDE2 = 3'd1;
localparam [2:0] NK_VOVL_WIDE1 = 3'd2;
localparam [2:0] NK_VOVL_MASK2 = 3'd3;
localparam [2:0] NK_VOVL_MASK1 = 3'd4;
localparam [2:0] NK_VOVL_WRED  = 3'd5;
localparam [2:0] NK_VOVL_V0S2  = 3'd6;
localparam [2:0] NK_VOVL_V0S1  = 3'd7;

// ---------------------------------------------------------------- memory access modes
localparam [2:0] NK_VMODE_UNIT   = 3'd0;
localparam [2:0] NK_VMODE_MASK   = 3'd1;
localparam [2:0] NK_VMODE_WHOLE  = 3'd2;
localparam [2:0] NK_VMODE_STRIDE = 3'd3;
localparam [2:0] NK_VMODE_INDEX  = 3'd4;
localparam [2:0] NK_VMODE_FF     = 3'd5;

// ---------------------------------------------------------------- scoreboard
localparam NK_VS_SLOTS      = 8;
localparam NK_VS_SLOT_W     = 3;
localparam NK_VS_WORDS      = NK_VREGS * NK_WORDS_PER_REG;
localparam NK_VS_PTR_W      = 7;
localparam NK_VS_GROUPS_W   = 5;
localparam NK_VS_OFF_W      = 10;
