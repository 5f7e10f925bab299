// ============================================================================
// nk_mem.vh : memory operation, size and status encodings
// ============================================================================

// ---------------------------------------------------------------- operations
// Shared by the tile port, the home bank requests and request packets.
localparam NK_OP_W             = 4;
localparam [3:0] NK_OP_READ    = 4'd0;
localparam [3:0] NK_OP_FETCH   = 4'd1;
localparam [3:0] NK_OP_WRITE   = 4'd2;
localparam [3:0] NK_OP_LR      = 4'd3;
localparam [3:0] NK_OP_SC      = 4'd4;
localparam [3:0] NK_OP_AMOSWAP = 4'd5;
localparam [3:0] NK_OP_AMOADD  = 4'd6;
localparam [3:0] NK_OP_AMOXOR  = 4'd7;
localparam [3:0] NK_OP_AMOAND  = 4'd8;
localparam [3:0] NK_OP_AMOOR   = 4'd9;
localparam [3:0] NK_OP_AMOMIN  = 4'd10;
localparam [3:0] NK_OP_AMOMAX  = 4'd11;
localparam [3:0] NK_OP_AMOMINU = 4'd12;
localparam [3:0] NK_OP_AMOMAXU = 4'd13;

// ---------------------------------------------------------------- sizes
// log2 of the byte count; every access is naturally aligned.
localparam NK_SIZE_W           = 3;
localparam [2:0] NK_SZ_1       = 3'd0;
localparam [2:0] NK_SZ_2       = 3'd1;
localparam [2:0] NK_SZ_4       = 3'd2;
localparam [2:0] NK_SZ_8       = 3'd3;
localparam [2:0] NK_SZ_16      = 3'd4;
localparam [2:0] NK_SZ_32      = 3'd5;
localparam [2:0] NK_SZ_64      = 3'd6;

// ---------------------------------------------------------------- response status
localparam NK_STATUS_W         = 2;
localparam [1:0] NK_ST_OK      = 2'd0;
localparam [1:0] NK_ST_ACCESS  = 2'd1;
localparam [1:0] NK_ST_BUS     = 2'd2;

// ---------------------------------------------------------------- window permissions
localparam NK_PERM_W           = 3;
localparam NK_PERM_R           = 0;
localparam NK_PERM_W_BIT       = 1;
localparam NK_PERM_X           = 2;

// ---------------------------------------------------------------- tile port requesters
localparam NK_SRC_W            = 2;
localparam [1:0] NK_SRC_CORE   = 2'd0;
localparam [1:0] NK_SRC_IFETCH = 2'd1;
localparam [1:0] NK_SRC_VLSU   = 2'd2;

// ---------------------------------------------------------------- fixed latencies
localparam NK_LOCAL_RSP_LAT    = 2;
localparam NK_VL_TAG_W         = 45;
localparam NK_VLSU_ID_W        = 4;
localparam NK_LOAD_ID_W        = 2;
