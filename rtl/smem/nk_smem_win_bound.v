// ============================================================================
// nk_smem_win_bound.v : partition windows reduced to one tile memory
// ============================================================================

module nk_smem_win_bound (
    cfg_part_i,
    tile_id_i,
    bounds_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam PREFIX_W = NK_PAGE_W - NK_LWIN_LOW_W;
  localparam [PREFIX_W-NK_TILE_ID_W-1:0] SMEM_PREFIX = NK_SMEM_BASE[NK_PADDR_W-1:NK_SMEM_SIZE_LOG];

  input wire [NK_CFG_PART_W-1:0] cfg_part_i;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  output reg [NK_WINDOWS*NK_LWIN_W-1:0] bounds_o;

  wire    [ PREFIX_W-1:0] prefix = {SMEM_PREFIX, tile_id_i};
  reg     [NK_PAGE_W-1:0] base;
  reg     [NK_PAGE_W-1:0] limit;
  reg     [NK_LWIN_W-1:0] bound;
  integer                 window;

  always @* begin
    for (window = 0; window < NK_WINDOWS; window = window + 1) begin
      base = cfg_part_i[NK_CFG_P_WIN_LSB+window*NK_CFG_WIN_W+NK_WIN_BASE_LSB+:NK_PAGE_W];
      limit = cfg_part_i[NK_CFG_P_WIN_LSB+window*NK_CFG_WIN_W+NK_WIN_LIMIT_LSB+:NK_PAGE_W];
      bound = {NK_LWIN_W{1'b0}};
      bound[NK_LWIN_BASE_LSB+:NK_LWIN_LOW_W] = base[NK_LWIN_LOW_W-1:0];
      bound[NK_LWIN_LIMIT_LSB+:NK_LWIN_LOW_W] = limit[NK_LWIN_LOW_W-1:0];
      bound[NK_LWIN_BASE_BELOW] = (base[NK_PAGE_W-1:NK_LWIN_LOW_W] < prefix);
      bound[NK_LWIN_BASE_AT] = (base[NK_PAGE_W-1:NK_LWIN_LOW_W] == prefix);
      bound[NK_LWIN_LIMIT_ABOVE] = (limit[NK_PAGE_W-1:NK_LWIN_LOW_W] > prefix);
      bound[NK_LWIN_LIMIT_AT] = (limit[NK_PAGE_W-1:NK_LWIN_LOW_W] == prefix);
      bound[NK_LWIN_PERM_LSB+:NK_PERM_W] =
          cfg_part_i[NK_CFG_P_WIN_LSB+window*NK_CFG_WIN_W+NK_WIN_PERM_LSB+:NK_PERM_W];
      bounds_o[window*NK_LWIN_W+:NK_LWIN_W] = bound;
    end
  end

endmodule
