// ============================================================================
// nk_smem_home_dec.v : bank words and check of a home request
// ============================================================================

module nk_smem_home_dec (
    tile_id_i,
    bounds_i,
    op_i,
    size_i,
    addr_i,
    mask_i,
    want_o,
    masks_o,
    cost_o,
    blocked_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam COST_W = 5;

  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_WINDOWS*NK_LWIN_W-1:0] bounds_i;
  input wire [NK_OP_W-1:0] op_i;
  input wire [NK_SIZE_W-1:0] size_i;
  input wire [NK_PADDR_W-1:0] addr_i;
  input wire [NK_BLOCK_BYTES-1:0] mask_i;
  output reg [NK_BANKS-1:0] want_o;
  output reg [NK_BANKS*NK_WORD_BYTES-1:0] masks_o;
  output reg [COST_W-1:0] cost_o;
  output wire blocked_o;

  // ---------------------------------------------------------------- operation
  wire [NK_BANK_W-1:0] first_bank = addr_i[NK_BANK_LSB+:NK_BANK_W];
  wire is_write = (op_i == NK_OP_WRITE);
  wire atomic_write = (op_i == NK_OP_SC) || ((op_i >= NK_OP_AMOSWAP) && (op_i <= NK_OP_AMOMAXU));
  wire atomic = (op_i == NK_OP_LR) || atomic_write;
  wire size_ok = !atomic || (size_i == NK_SZ_4) || (size_i == NK_SZ_8);
  wire mine = (addr_i[NK_PADDR_W-1:NK_SMEM_SIZE_LOG] == NK_SMEM_BASE[NK_PADDR_W-1:NK_SMEM_SIZE_LOG])
            && (addr_i[NK_SMEM_SIZE_LOG-1:NK_TILE_MEM_LOG] == tile_id_i);
  wire permitted;
  wire unused_row = &{1'b0, addr_i[NK_PAGE_LSB-1:NK_BANK_LSB+NK_BANK_W]};

  nk_smem_win_local u_win (
      .bounds_i   (bounds_i),
      .page_i     (addr_i[NK_PAGE_LSB+:NK_LWIN_LOW_W]),
      .op_i       (op_i),
      .permitted_o(permitted)
  );

  assign blocked_o = !(permitted && mine && size_ok);

  // ---------------------------------------------------------------- words
  wire [NK_WORD_BYTES-1:0] word_mask = (size_i == NK_SZ_1) ? (8'h01 << addr_i[2:0]) :
                                       (size_i == NK_SZ_2) ? (8'h03 << addr_i[2:0]) :
                                       (size_i == NK_SZ_4) ? (8'h0f << addr_i[2:0]) : 8'hff;
  // One word for 8 bytes or fewer, else the aligned group
  wire [NK_BANKS-1:0] span = (size_i == NK_SZ_16) ? (8'h03 << {first_bank[2:1], 1'b0}) :
                             (size_i == NK_SZ_32) ? (8'h0f << {first_bank[2], 2'b00}) :
                             (size_i == NK_SZ_64) ? 8'hff : (8'h01 << first_bank);
  reg [NK_WORD_BYTES-1:0] lane_mask;

  always @* begin : word_decode
    integer lane;
    want_o  = {NK_BANKS{1'b0}};
    masks_o = {(NK_BANKS * NK_WORD_BYTES) {1'b0}};
    cost_o  = {COST_W{1'b0}};
    for (lane = 0; lane < NK_BANKS; lane = lane + 1) begin
      lane_mask = (size_i > NK_SZ_8) ? mask_i[lane*NK_WORD_BYTES+:NK_WORD_BYTES] : word_mask;
      masks_o[lane*NK_WORD_BYTES+:NK_WORD_BYTES] = lane_mask;
      want_o[lane] = span[lane] && (!is_write || (lane_mask != {NK_WORD_BYTES{1'b0}}));
      if (want_o[lane]) begin
        cost_o = cost_o + ((atomic_write || (is_write && (lane_mask != {NK_WORD_BYTES{1'b1}})))
                           ? 5'd2 : 5'd1);
      end
    end
  end

endmodule
