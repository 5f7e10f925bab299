// ============================================================================
// nk_lhm_map.v : lane maps, slot sets and map requests to the tiles
// ============================================================================

module nk_lhm_map (
    clk_i,
    rst_ni,
    lc_valid_i,
    lc_write_i,
    lc_tile_i,
    lc_wdata_i,
    lc_ready_o,
    lc_rdata_o,
    lc_err_o,
    fn_valid_i,
    fn_tile_i,
    fn_slot_i,
    fn_ready_o,
    lane_out_o,
    busy_o,
    irq_fenced_o,
    irq_exhausted_o,
    irq_spare_bad_o,
    map_req_o,
    map_copy_o,
    map_from_o,
    map_to_o,
    map_o,
    map_ack_i
);

  `include "nk_addr.vh"
  `include "nk_lhm.vh"

  localparam SLOTS = NK_LHM_SLOTS;
  localparam SW = NK_LHM_SLOT_W;
  localparam LANES = 4;

  // Engine states
  localparam [2:0] EN_IDLE = 3'd0;
  localparam [2:0] EN_FENCE = 3'd1;
  localparam [2:0] EN_WRITE = 3'd2;
  localparam [2:0] EN_REQ = 3'd3;
  localparam [2:0] EN_DROP = 3'd4;

  input wire clk_i;
  input wire rst_ni;
  input wire lc_valid_i;
  input wire lc_write_i;
  input wire [NK_TILE_ID_W-1:0] lc_tile_i;
  input wire [31:0] lc_wdata_i;
  output reg lc_ready_o;
  output wire [31:0] lc_rdata_o;
  output reg lc_err_o;
  input wire fn_valid_i;
  input wire [NK_TILE_ID_W-1:0] fn_tile_i;
  input wire [SW-1:0] fn_slot_i;
  output wire fn_ready_o;
  output wire [NK_TILES*SLOTS-1:0] lane_out_o;
  output wire busy_o;
  output reg irq_fenced_o;
  output reg irq_exhausted_o;
  output reg irq_spare_bad_o;
  output reg [NK_TILES-1:0] map_req_o;
  output reg map_copy_o;
  output reg [SW-1:0] map_from_o;
  output reg [SW-1:0] map_to_o;
  output reg [NK_LHM_MAP_W-1:0] map_o;
  input wire [NK_TILES-1:0] map_ack_i;

  // ==========================================================================
  // Tile state
  // ==========================================================================

  reg [NK_LHM_MAP_W-1:0] map_q     [0:NK_TILES-1];
  reg [       SLOTS-1:0] fenced_q  [0:NK_TILES-1];
  reg [       SLOTS-1:0] unusable_q[0:NK_TILES-1];
  reg [       SLOTS-1:0] worn_q    [0:NK_TILES-1];
  reg [    NK_TILES-1:0] ack_q;

  function automatic [31:0] lane_cfg;
    input [NK_LHM_MAP_W-1:0] map;
    input [SLOTS-1:0] fenced;
    input [SLOTS-1:0] unusable;
    input [SLOTS-1:0] worn;
    begin
      lane_cfg = {1'b0, worn, unusable, fenced, 4'd0, map};
    end
  endfunction

  // Slots named by a map, one bit per slot
  function automatic [SLOTS-1:0] used_slots;
    input [NK_LHM_MAP_W-1:0] map;
    integer lane;
    begin
      used_slots = {SLOTS{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (map[lane*SW+:SW] < SLOTS) begin
          used_slots[map[lane*SW+:SW]] = 1'b1;
        end
      end
    end
  endfunction

  genvar tile;
  generate
    for (tile = 0; tile < NK_TILES; tile = tile + 1) begin : g_out
      assign lane_out_o[tile*SLOTS+:SLOTS] = fenced_q[tile] | unusable_q[tile] | worn_q[tile];
    end
  endgenerate

  assign lc_rdata_o = lane_cfg(
      map_q[lc_tile_i], fenced_q[lc_tile_i], unusable_q[lc_tile_i], worn_q[lc_tile_i]
  );

  // ==========================================================================
  // Requests
  // ==========================================================================

  reg [2:0] en_q;
  reg [NK_TILE_ID_W-1:0] tile_q;
  reg [SW-1:0] slot_q;
  reg [NK_LHM_MAP_W-1:0] cur_map_q;
  reg [SLOTS-1:0] cur_out_q;
  reg [31:0] new_cfg_q;
  reg is_fence_q;

  wire idle = en_q == EN_IDLE;
  wire take_fence = idle && fn_valid_i;
  wire take_write = idle && !fn_valid_i && lc_valid_i && lc_write_i && !lc_ready_o;
  assign fn_ready_o = take_fence;
  assign busy_o     = (en_q == EN_REQ) || (en_q == EN_DROP);

  // ---------------------------------------------------------------- fence decision
  // Decided from the tile state captured in the cycle before.
  wire [       SLOTS-1:0] cur_used = used_slots(cur_map_q);
  wire [       SLOTS-1:0] spare_bit = ~cur_used;
  wire                    slot_mapped = cur_used[slot_q];
  wire                    slot_out = cur_out_q[slot_q];
  wire                    spare_ok = (spare_bit & ~cur_out_q) != {SLOTS{1'b0}};
  reg  [          SW-1:0] spare_slot;
  reg  [NK_LHM_MAP_W-1:0] moved_map;

  always @(*) begin : fence_map
    integer n;
    spare_slot = {SW{1'b0}};
    for (n = SLOTS - 1; n >= 0; n = n - 1) begin
      if (spare_bit[n]) begin
        spare_slot = n[SW-1:0];
      end
    end
    moved_map = cur_map_q;
    for (n = 0; n < LANES; n = n + 1) begin
      if (cur_map_q[n*SW+:SW] == slot_q) begin
        moved_map[n*SW+:SW] = spare_slot;
      end
    end
  end

  // ---------------------------------------------------------------- write check
  wire [NK_LHM_MAP_W-1:0] w_map = new_cfg_q[NK_LC_MAP_LSB+:NK_LHM_MAP_W];
  wire [SLOTS-1:0] w_fenced = new_cfg_q[NK_LC_FENCED_LSB+:SLOTS];
  wire [SLOTS-1:0] w_unusable = new_cfg_q[NK_LC_UNUSABLE_LSB+:SLOTS];
  wire [SLOTS-1:0] w_worn = new_cfg_q[NK_LC_WORN_LSB+:SLOTS];
  wire [SLOTS-1:0] w_used = used_slots(w_map);
  wire                    w_distinct = (w_used == 5'b01111) || (w_used == 5'b10111) || (w_used == 5'b11011) ||
                                       (w_used == 5'b11101) || (w_used == 5'b11110);
  wire w_ok = w_distinct && ((w_used & (w_fenced | w_unusable)) == {SLOTS{1'b0}});
  wire w_moves = w_map != cur_map_q;

  // ==========================================================================
  // Engine
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin : engine
    integer n;
    if (!rst_ni) begin
      en_q            <= EN_IDLE;
      is_fence_q      <= 1'b0;
      tile_q          <= {NK_TILE_ID_W{1'b0}};
      slot_q          <= {SW{1'b0}};
      cur_map_q       <= NK_LHM_MAP_IDENTITY;
      cur_out_q       <= {SLOTS{1'b0}};
      new_cfg_q       <= 32'd0;
      lc_ready_o      <= 1'b0;
      lc_err_o        <= 1'b0;
      irq_fenced_o    <= 1'b0;
      irq_exhausted_o <= 1'b0;
      irq_spare_bad_o <= 1'b0;
      ack_q           <= {NK_TILES{1'b0}};
      map_req_o       <= {NK_TILES{1'b0}};
      map_copy_o      <= 1'b0;
      map_from_o      <= {SW{1'b0}};
      map_to_o        <= {SW{1'b0}};
      map_o           <= NK_LHM_MAP_IDENTITY;
      for (n = 0; n < NK_TILES; n = n + 1) begin
        map_q[n]      <= NK_LHM_MAP_IDENTITY;
        fenced_q[n]   <= {SLOTS{1'b0}};
        unusable_q[n] <= {SLOTS{1'b0}};
        worn_q[n]     <= {SLOTS{1'b0}};
      end
    end else begin
      ack_q           <= map_ack_i;
      lc_ready_o      <= 1'b0;
      irq_fenced_o    <= 1'b0;
      irq_exhausted_o <= 1'b0;
      irq_spare_bad_o <= 1'b0;

      // Reads are answered at once, also while a request is out
      if (lc_valid_i && !lc_write_i && !lc_ready_o) begin
        lc_ready_o <= 1'b1;
        lc_err_o   <= 1'b0;
      end

      case (en_q)
        EN_IDLE: begin
          if (take_fence || take_write) begin
            tile_q <= take_fence ? fn_tile_i : lc_tile_i;
            slot_q <= fn_slot_i;
            new_cfg_q <= lc_wdata_i;
            is_fence_q <= take_fence;
            cur_map_q <= map_q[take_fence?fn_tile_i : lc_tile_i];
            cur_out_q  <= fenced_q[take_fence ? fn_tile_i : lc_tile_i] |
                          unusable_q[take_fence ? fn_tile_i : lc_tile_i] |
                          worn_q[take_fence ? fn_tile_i : lc_tile_i];
            en_q <= take_fence ? EN_FENCE : EN_WRITE;
          end
        end

        EN_FENCE: begin
          en_q <= EN_IDLE;
          if (slot_out) begin
            // Already out of service
          end else if (!slot_mapped) begin
            unusable_q[tile_q][slot_q] <= 1'b1;
            irq_spare_bad_o            <= 1'b1;
          end else if (!spare_ok) begin
            worn_q[tile_q][slot_q] <= 1'b1;
            irq_exhausted_o        <= 1'b1;
          end else begin
            fenced_q[tile_q][slot_q] <= 1'b1;
            map_q[tile_q]            <= moved_map;
            map_copy_o               <= 1'b1;
            map_from_o               <= slot_q;
            map_to_o                 <= spare_slot;
            map_o                    <= moved_map;
            map_req_o[tile_q]        <= 1'b1;
            en_q                     <= EN_REQ;
          end
        end

        EN_WRITE: begin
          if (!w_ok) begin
            en_q       <= EN_IDLE;
            lc_ready_o <= 1'b1;
            lc_err_o   <= 1'b1;
          end else begin
            map_q[tile_q]      <= w_map;
            fenced_q[tile_q]   <= w_fenced;
            unusable_q[tile_q] <= w_unusable;
            worn_q[tile_q]     <= w_worn;
            if (w_moves) begin
              map_copy_o        <= 1'b0;
              map_from_o        <= {SW{1'b0}};
              map_to_o          <= {SW{1'b0}};
              map_o             <= w_map;
              map_req_o[tile_q] <= 1'b1;
              en_q              <= EN_REQ;
            end else begin
              en_q       <= EN_IDLE;
              lc_ready_o <= 1'b1;
              lc_err_o   <= 1'b0;
            end
          end
        end

        EN_REQ: begin
          if (ack_q[tile_q]) begin
            map_req_o[tile_q] <= 1'b0;
            en_q              <= EN_DROP;
          end
        end

        default: begin
          if (!ack_q[tile_q]) begin
            en_q <= EN_IDLE;
            if (is_fence_q) begin
              irq_fenced_o <= 1'b1;
            end else begin
              lc_ready_o <= 1'b1;
              lc_err_o   <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  wire unused_cfg = ^{new_cfg_q[31], new_cfg_q[15:12]};

endmodule
