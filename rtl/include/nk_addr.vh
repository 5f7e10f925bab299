// ============================================================================
// nk_addr.vh : physical address map and tile memory geometry
// ============================================================================

// ---------------------------------------------------------------- address map
localparam NK_PADDR_W      = 40;

localparam [39:0] NK_CTRL_BASE = 40'h00_0200_0000;
localparam NK_CTRL_SIZE_LOG    = 16;
localparam [39:0] NK_SMEM_BASE = 40'h00_1000_0000;
localparam NK_SMEM_SIZE_LOG    = 21;
localparam [39:0] NK_DRAM_BASE = 40'h00_8000_0000;

// ---------------------------------------------------------------- mesh and tiles
localparam NK_TILES        = 16;
localparam NK_TILE_ID_W    = 4;
localparam NK_MESH_DIM     = 4;
localparam NK_HARTS        = 16;
localparam NK_HART_W       = 4;
localparam NK_PARTS        = 4;
localparam NK_PART_W       = 2;

// ---------------------------------------------------------------- tile memory
localparam NK_TILE_MEM_LOG = 17;
localparam NK_BANKS        = 8;
localparam NK_BANK_W       = 3;
localparam NK_BANK_LSB     = 3;
localparam NK_ROWS         = 2048;
localparam NK_ROW_W        = 11;
localparam NK_ROW_LSB      = 6;
localparam NK_WORD_W       = 64;
localparam NK_WORD_BYTES   = 8;

// ---------------------------------------------------------------- pages and blocks
localparam NK_PAGE_LSB     = 12;
localparam NK_PAGE_W       = 28;
localparam NK_BLOCK_LSB    = 6;
localparam NK_BLOCK_BYTES  = 64;
localparam NK_BLOCK_W      = 512;
localparam NK_BLOCK_WORDS  = 8;
