// ============================================================================
// nk_cfg.vh : configuration bus, register maps and interrupt sources
// ============================================================================

// ---------------------------------------------------------------- window fields
localparam NK_WINDOWS          = 8;
localparam NK_CFG_WIN_W        = 59;
localparam NK_WIN_BASE_LSB     = 0;
localparam NK_WIN_LIMIT_LSB    = 28;
localparam NK_WIN_PERM_LSB     = 56;

// ---------------------------------------------------------------- per-partition fields
localparam NK_CFG_P_WIN_LSB    = 0;
localparam NK_CFG_P_WEIGHT_LSB = 472;
localparam NK_WEIGHT_W         = 8;
localparam NK_CFG_P_MRATE_LSB  = 480;
localparam NK_CFG_P_MBURST_LSB = 496;
localparam NK_CFG_P_MEN        = 512;
localparam NK_CFG_P_PRATE_LSB  = 513;
localparam NK_CFG_P_PBURST_LSB = 529;
localparam NK_CFG_P_PEN        = 545;
localparam NK_CFG_P_QUOTA_LSB  = 546;
localparam NK_QUOTA_W          = 7;
localparam NK_CFG_P_VC         = 553;
localparam NK_CFG_PART_W       = 554;
localparam NK_RATE_W           = 16;
localparam NK_RATE_FRAC        = 8;
localparam NK_BURST_W          = 16;

// ---------------------------------------------------------------- local window bounds
// A window as one tile memory sees it: the page bits above the tile's 32
// pages are compared with the tile once, when the bus is registered, and only
// the low five page bits are left for each request.
localparam NK_LWIN_LOW_W       = 5;
localparam NK_LWIN_BASE_LSB    = 0;
localparam NK_LWIN_LIMIT_LSB   = 5;
localparam NK_LWIN_BASE_BELOW  = 10;
localparam NK_LWIN_BASE_AT     = 11;
localparam NK_LWIN_LIMIT_ABOVE = 12;
localparam NK_LWIN_LIMIT_AT    = 13;
localparam NK_LWIN_PERM_LSB    = 14;
localparam NK_LWIN_W           = 17;

// ---------------------------------------------------------------- bus layout
localparam NK_CFG_TILE_PART_LSB = 2216;
localparam NK_CFG_SAFETY_LSB    = 2248;
localparam NK_CFG_W             = 2250;

// ---------------------------------------------------------------- reset table
localparam [NK_PAGE_W-1:0] NK_RST_WIN0_LIMIT = 28'hfff_ffff;
localparam [7:0]  NK_RST_WEIGHT = 8'd1;
localparam [6:0]  NK_RST_QUOTA  = 7'd16;

// ---------------------------------------------------------------- configuration registers
// Byte offsets in the 64 KiB AXI4-Lite space, all registers 32 bits.
localparam NK_CSR_ADDR_W          = 16;
localparam [15:0] NK_CR_ID           = 16'h0000;
localparam [15:0] NK_CR_STATUS       = 16'h0004;
localparam [15:0] NK_CR_FETCH_EN     = 16'h0010;
localparam [15:0] NK_CR_PRESCALE     = 16'h0014;
localparam [15:0] NK_CR_MTIME_LO     = 16'h0018;
localparam [15:0] NK_CR_MTIME_HI     = 16'h001c;
localparam [15:0] NK_CR_IRQ_STATUS   = 16'h0020;
localparam [15:0] NK_CR_IRQ_ENABLE   = 16'h0024;
localparam [15:0] NK_CR_SAFE_ENABLE  = 16'h0028;
localparam [15:0] NK_CR_ERR_STATUS   = 16'h0040;
localparam [15:0] NK_CR_ERR_INFO     = 16'h0044;
localparam [15:0] NK_CR_ERR_ADDR_LO  = 16'h0048;
localparam [15:0] NK_CR_ERR_ADDR_HI  = 16'h004c;
localparam [15:0] NK_CR_ERR_POP      = 16'h0050;
localparam [15:0] NK_CR_BARRIER_MASK = 16'h0080;
localparam [15:0] NK_CR_BOOT_ADDR    = 16'h0100;
localparam [15:0] NK_CR_TILE_PART    = 16'h1000;
localparam [15:0] NK_CR_SAFETY_PART  = 16'h1004;
localparam [15:0] NK_CR_COMMIT       = 16'h1008;
localparam [15:0] NK_CR_COMMIT_STAT  = 16'h100c;
localparam [15:0] NK_CR_PART_SHADOW  = 16'h1100;
localparam [15:0] NK_CR_ACTIVE       = 16'h2000;
localparam [15:0] NK_CR_LHM_BASE     = 16'h8000;

localparam [31:0] NK_ID_VALUE        = 32'h4e4b_0100;

// Per-partition block of the shadow table, at NK_CR_PART_SHADOW + 0x100 * p
localparam [7:0] NK_PR_WIN_BASE   = 8'h00;
localparam [7:0] NK_PR_WIN_LIMIT  = 8'h04;
localparam [7:0] NK_PR_WIN_PERM   = 8'h08;
localparam [7:0] NK_PR_WEIGHT     = 8'h80;
localparam [7:0] NK_PR_MESH_RATE  = 8'h84;
localparam [7:0] NK_PR_MESH_BURST = 8'h88;
localparam [7:0] NK_PR_PORT_RATE  = 8'h8c;
localparam [7:0] NK_PR_PORT_BURST = 8'h90;
localparam [7:0] NK_PR_AXI_QUOTA  = 8'h94;
localparam [7:0] NK_PR_VC_LEVEL   = 8'h98;

// ---------------------------------------------------------------- hart-visible registers
// Byte offsets in the 64 KiB cluster control region.
localparam [15:0] NK_HR_MSIP       = 16'h0000;
localparam [15:0] NK_HR_MTIMECMP   = 16'h4000;
localparam [15:0] NK_HR_MTIME      = 16'hbff8;
localparam [15:0] NK_HR_ARRIVE     = 16'hc000;
localparam [15:0] NK_HR_SAFE_CAUSE = 16'hd000;
localparam [15:0] NK_HR_SAFE_CLEAR = 16'hd004;
localparam [15:0] NK_HR_HIST_RDPTR = 16'hd008;
localparam [15:0] NK_HR_HIST_WRPTR = 16'hd00c;

// ---------------------------------------------------------------- interrupt sources
localparam NK_IRQ_SRCS            = 6;
localparam NK_IRQ_ERR             = 0;
localparam NK_IRQ_FENCED          = 1;
localparam NK_IRQ_EXHAUSTED       = 2;
localparam NK_IRQ_HIST            = 3;
localparam NK_IRQ_SPARE_BAD       = 4;
localparam NK_IRQ_UNTESTED        = 5;

// ---------------------------------------------------------------- barriers and error log
localparam NK_BARRIERS            = 8;
localparam NK_ERR_DEPTH           = 8;
localparam NK_ERR_KIND_W          = 2;
localparam [1:0] NK_ERR_WINDOW    = 2'd1;
localparam [1:0] NK_ERR_BUS       = 2'd2;
localparam [1:0] NK_ERR_HART_REG  = 2'd3;
