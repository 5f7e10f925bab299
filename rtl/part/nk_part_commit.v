// ============================================================================
// nk_part_commit.v : shadow and active partition tables, commit sequence
// ============================================================================

module nk_part_commit (
    clk_i,
    rst_ni,
    wr_valid_i,
    addr_i,
    wr_data_i,
    wr_strb_i,
    rd_hit_o,
    rd_data_o,
    held_i,
    lhm_held_i,
    axi_busy_i,
    busy_o,
    cfg_o,
    hold_o,
    lhm_hold_o,
    icache_inv_o
);

  `include "nk_addr.vh"
  `include "nk_cfg.vh"

  localparam DWELL_COPY = 4;
  localparam TILE_W = NK_TILES * NK_PART_W;
  localparam WIN_REC_W = NK_CFG_WIN_W;
  localparam PART_REC_W = NK_CFG_PART_W - NK_CFG_P_WEIGHT_LSB;

  // Per-partition fields, relative to the weight
  localparam PR_WEIGHT = 0;
  localparam PR_MRATE = NK_CFG_P_MRATE_LSB - NK_CFG_P_WEIGHT_LSB;
  localparam PR_MBURST = NK_CFG_P_MBURST_LSB - NK_CFG_P_WEIGHT_LSB;
  localparam PR_MEN = NK_CFG_P_MEN - NK_CFG_P_WEIGHT_LSB;
  localparam PR_PRATE = NK_CFG_P_PRATE_LSB - NK_CFG_P_WEIGHT_LSB;
  localparam PR_PBURST = NK_CFG_P_PBURST_LSB - NK_CFG_P_WEIGHT_LSB;
  localparam PR_PEN = NK_CFG_P_PEN - NK_CFG_P_WEIGHT_LSB;
  localparam PR_QUOTA = NK_CFG_P_QUOTA_LSB - NK_CFG_P_WEIGHT_LSB;
  localparam PR_VC = NK_CFG_P_VC - NK_CFG_P_WEIGHT_LSB;

  // Commit states
  localparam [2:0] CM_IDLE = 3'd0;
  localparam [2:0] CM_HELD = 3'd1;
  localparam [2:0] CM_COPY = 3'd2;
  localparam [2:0] CM_WAIT = 3'd3;
  localparam [2:0] CM_INV = 3'd4;
  localparam [2:0] CM_DONE = 3'd5;

  // Register selects inside a table
  localparam [3:0] SEL_NONE = 4'd0;
  localparam [3:0] SEL_TILE_PART = 4'd1;
  localparam [3:0] SEL_SAFETY = 4'd2;
  localparam [3:0] SEL_COMMIT = 4'd3;
  localparam [3:0] SEL_STATUS = 4'd4;
  localparam [3:0] SEL_BASE = 4'd5;
  localparam [3:0] SEL_LIMIT = 4'd6;
  localparam [3:0] SEL_PERM = 4'd7;
  localparam [3:0] SEL_WEIGHT = 4'd8;
  localparam [3:0] SEL_MRATE = 4'd9;
  localparam [3:0] SEL_MBURST = 4'd10;
  localparam [3:0] SEL_PRATE = 4'd11;
  localparam [3:0] SEL_PBURST = 4'd12;
  localparam [3:0] SEL_QUOTA = 4'd13;
  localparam [3:0] SEL_VC = 4'd14;

  input wire clk_i;
  input wire rst_ni;
  input wire wr_valid_i;
  input wire [NK_CSR_ADDR_W-1:0] addr_i;
  input wire [31:0] wr_data_i;
  input wire [3:0] wr_strb_i;
  output wire rd_hit_o;
  output wire [31:0] rd_data_o;
  input wire [NK_TILES-1:0] held_i;
  input wire lhm_held_i;
  input wire [NK_PARTS-1:0] axi_busy_i;
  output wire busy_o;
  output wire [NK_CFG_W-1:0] cfg_o;
  output wire [NK_TILES-1:0] hold_o;
  output wire lhm_hold_o;
  output wire [NK_TILES-1:0] icache_inv_o;

  reg [NK_CFG_W-1:0] shadow_q;
  reg [NK_CFG_W-1:0] active_q;

  // ==========================================================================
  // Register decode
  // ==========================================================================

  // Decode one offset into a table, a register select, a partition and a
  // window. Offsets 0x1xxx are the shadow copy and 0x2xxx the active one.
  function [9:0] decode;
    input [NK_CSR_ADDR_W-1:0] addr;
    reg [3:0] sel;
    reg       active;
    reg [1:0] part;
    reg [2:0] win;
    begin
      sel    = SEL_NONE;
      active = addr[13];
      part   = addr[9:8] - 2'd1;
      win    = addr[6:4];
      if (addr[15:14] == 2'b00 && addr[13] != addr[12]) begin
        if (addr[11:8] == 4'd0) begin
          case (addr[7:0])
            8'h00:   sel = SEL_TILE_PART;
            8'h04:   sel = SEL_SAFETY;
            8'h08:   sel = active ? SEL_NONE : SEL_COMMIT;
            8'h0c:   sel = active ? SEL_NONE : SEL_STATUS;
            default: sel = SEL_NONE;
          endcase
        end else if (addr[11:8] <= 4'd4) begin
          if (!addr[7]) begin
            case (addr[3:2])
              2'd0:    sel = SEL_BASE;
              2'd1:    sel = SEL_LIMIT;
              2'd2:    sel = SEL_PERM;
              default: sel = SEL_NONE;
            endcase
          end else begin
            case (addr[6:0])
              7'h00:   sel = SEL_WEIGHT;
              7'h04:   sel = SEL_MRATE;
              7'h08:   sel = SEL_MBURST;
              7'h0c:   sel = SEL_PRATE;
              7'h10:   sel = SEL_PBURST;
              7'h14:   sel = SEL_QUOTA;
              7'h18:   sel = SEL_VC;
              default: sel = SEL_NONE;
            endcase
          end
        end
      end
      decode = {active, part, win, sel};
    end
  endfunction

  // ---------------------------------------------------------------- commit state
  reg  [           2:0] cm_state_q;
  reg  [  NK_PARTS-1:0] cm_mask_q;
  reg  [  NK_PARTS-1:0] cm_last_q;
  reg  [  NK_TILES-1:0] cm_tiles_q;
  reg                   cm_lhm_q;
  reg  [           2:0] cm_count_q;
  reg  [          15:0] cm_done_q;
  reg  [  NK_TILES-1:0] hold_q;
  reg                   lhm_hold_q;
  reg  [  NK_TILES-1:0] inv_q;

  // ---------------------------------------------------------------- read port
  // Window records and per-partition fields of both tables, indexed by
  // {active, partition, window}, so the read is one mux tree per field.
  wire [           9:0] rd_dec;
  wire [           3:0] rd_sel;
  wire [ WIN_REC_W-1:0] rd_win;
  wire [PART_REC_W-1:0] rd_prec;
  wire [    TILE_W-1:0] rd_tiles;
  wire [ NK_PART_W-1:0] rd_safety;
  reg  [          31:0] rd_data;
  wire [ WIN_REC_W-1:0] win_rec    [0:2*NK_PARTS*NK_WINDOWS-1];
  wire [PART_REC_W-1:0] part_rec   [           0:2*NK_PARTS-1];

  genvar tb;
  genvar p;
  genvar w;
  generate
    for (tb = 0; tb < 2; tb = tb + 1) begin : g_rd_table
      for (p = 0; p < NK_PARTS; p = p + 1) begin : g_rd_part
        for (w = 0; w < NK_WINDOWS; w = w + 1) begin : g_rd_win
          assign win_rec[(tb*NK_PARTS+p)*NK_WINDOWS+w] =
              (tb == 1) ? active_q[p*NK_CFG_PART_W+w*NK_CFG_WIN_W+:WIN_REC_W] :
                         shadow_q[p*NK_CFG_PART_W+w*NK_CFG_WIN_W+:WIN_REC_W];
        end
        assign part_rec[tb*NK_PARTS+p] =
            (tb == 1) ? active_q[p*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:PART_REC_W] :
                       shadow_q[p*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:PART_REC_W];
      end
    end
  endgenerate

  assign rd_dec = decode(addr_i);
  assign rd_sel = rd_dec[3:0];
  assign rd_win = win_rec[rd_dec[9:4]];
  assign rd_prec = part_rec[rd_dec[9:7]];
  assign rd_tiles  = rd_dec[9] ? active_q[NK_CFG_TILE_PART_LSB+:TILE_W] :
                                 shadow_q[NK_CFG_TILE_PART_LSB+:TILE_W];
  assign rd_safety = rd_dec[9] ? active_q[NK_CFG_SAFETY_LSB+:NK_PART_W] :
                                 shadow_q[NK_CFG_SAFETY_LSB+:NK_PART_W];

  always @(*) begin
    rd_data = 32'd0;
    case (rd_sel)
      SEL_TILE_PART: rd_data = rd_tiles;
      SEL_SAFETY:    rd_data[NK_PART_W-1:0] = rd_safety;
      SEL_STATUS:    rd_data = {cm_done_q, 8'd0, cm_last_q, 3'd0, cm_state_q != CM_IDLE};
      SEL_BASE:      rd_data[NK_PAGE_W-1:0] = rd_win[NK_WIN_BASE_LSB+:NK_PAGE_W];
      SEL_LIMIT:     rd_data[NK_PAGE_W-1:0] = rd_win[NK_WIN_LIMIT_LSB+:NK_PAGE_W];
      SEL_PERM:      rd_data[2:0] = rd_win[NK_WIN_PERM_LSB+:3];
      SEL_WEIGHT:    rd_data[NK_WEIGHT_W-1:0] = rd_prec[PR_WEIGHT+:NK_WEIGHT_W];
      SEL_MRATE: begin
        rd_data[NK_RATE_W-1:0] = rd_prec[PR_MRATE+:NK_RATE_W];
        rd_data[31]            = rd_prec[PR_MEN];
      end
      SEL_MBURST:    rd_data[NK_BURST_W-1:0] = rd_prec[PR_MBURST+:NK_BURST_W];
      SEL_PRATE: begin
        rd_data[NK_RATE_W-1:0] = rd_prec[PR_PRATE+:NK_RATE_W];
        rd_data[31]            = rd_prec[PR_PEN];
      end
      SEL_PBURST:    rd_data[NK_BURST_W-1:0] = rd_prec[PR_PBURST+:NK_BURST_W];
      SEL_QUOTA:     rd_data[NK_QUOTA_W-1:0] = rd_prec[PR_QUOTA+:NK_QUOTA_W];
      SEL_VC:        rd_data[0] = rd_prec[PR_VC];
      default:       rd_data = 32'd0;
    endcase
  end

  assign rd_hit_o  = rd_sel != SEL_NONE;
  assign rd_data_o = rd_data;

  // ---------------------------------------------------------------- write port
  // A write reaches the shadow table only, so the image read at the same
  // offset is the old value that the byte strobes merge into.
  wire        wr_shadow;
  wire        cm_start;
  wire [ 1:0] wr_part;
  wire [ 2:0] wr_win;
  reg  [31:0] wr_new;

  assign wr_shadow = wr_valid_i && !rd_dec[9];
  assign wr_part   = rd_dec[8:7];
  assign wr_win    = rd_dec[6:4];
  assign cm_start  = wr_shadow && rd_sel == SEL_COMMIT && cm_state_q == CM_IDLE && wr_strb_i[0];

  always @(*) begin : write_merge
    integer b;
    for (b = 0; b < 4; b = b + 1) begin
      wr_new[b*8+:8] = wr_strb_i[b] ? wr_data_i[b*8+:8] : rd_data[b*8+:8];
    end
  end

  // A quota of 0, or an enabled bucket that never refills, would keep a
  // request waiting that only a commit could release, while the commit waits
  // for that request. Such values are stored as the smallest that moves.
  wire [NK_QUOTA_W-1:0] wr_quota;
  wire [ NK_RATE_W-1:0] wr_rate;

  assign wr_quota = (wr_new[NK_QUOTA_W-1:0] == {NK_QUOTA_W{1'b0}}) ? {{(NK_QUOTA_W - 1) {1'b0}}, 1'b1} :
                                                                      wr_new[NK_QUOTA_W-1:0];
  assign wr_rate  = (wr_new[31] && (wr_new[NK_RATE_W-1:0] == {NK_RATE_W{1'b0}})) ?
                    {{(NK_RATE_W - 1) {1'b0}}, 1'b1} : wr_new[NK_RATE_W-1:0];

  // ==========================================================================
  // Tables
  // ==========================================================================

  // Every field is written at a fixed position: the loops below unroll into
  // one enable per field, and the commit copy is a per-bit select.
  always @(posedge clk_i or negedge rst_ni) begin : table_regs
    integer pi;
    integer wi;
    integer ti;
    if (!rst_ni) begin
      shadow_q <= {NK_CFG_W{1'b0}};
      active_q <= {NK_CFG_W{1'b0}};
      for (pi = 0; pi < NK_PARTS; pi = pi + 1) begin
        shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W] <= NK_RST_WEIGHT;
        shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W]   <= NK_RST_QUOTA;
        active_q[pi*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W] <= NK_RST_WEIGHT;
        active_q[pi*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W]   <= NK_RST_QUOTA;
      end
      shadow_q[NK_WIN_LIMIT_LSB+:NK_PAGE_W] <= NK_RST_WIN0_LIMIT;
      shadow_q[NK_WIN_PERM_LSB+:3]          <= 3'b111;
      active_q[NK_WIN_LIMIT_LSB+:NK_PAGE_W] <= NK_RST_WIN0_LIMIT;
      active_q[NK_WIN_PERM_LSB+:3]          <= 3'b111;
    end else begin

      // Shadow writes, field by field
      if (wr_shadow && rd_sel == SEL_TILE_PART) begin
        shadow_q[NK_CFG_TILE_PART_LSB+:TILE_W] <= wr_new;
      end
      if (wr_shadow && rd_sel == SEL_SAFETY) begin
        shadow_q[NK_CFG_SAFETY_LSB+:NK_PART_W] <= wr_new[NK_PART_W-1:0];
      end
      for (pi = 0; pi < NK_PARTS; pi = pi + 1) begin
        for (wi = 0; wi < NK_WINDOWS; wi = wi + 1) begin
          if (wr_shadow && wr_part == pi[1:0] && wr_win == wi[2:0]) begin
            case (rd_sel)
              SEL_BASE:
              shadow_q[pi*NK_CFG_PART_W+wi*NK_CFG_WIN_W+NK_WIN_BASE_LSB+:NK_PAGE_W] <= wr_new[NK_PAGE_W-1:0];
              SEL_LIMIT:
              shadow_q[pi*NK_CFG_PART_W+wi*NK_CFG_WIN_W+NK_WIN_LIMIT_LSB+:NK_PAGE_W] <= wr_new[NK_PAGE_W-1:0];
              SEL_PERM:
              shadow_q[pi*NK_CFG_PART_W+wi*NK_CFG_WIN_W+NK_WIN_PERM_LSB+:3] <= wr_new[2:0];
              default: ;
            endcase
          end
        end
        if (wr_shadow && wr_part == pi[1:0]) begin
          case (rd_sel)
            SEL_WEIGHT:
            shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W] <= wr_new[NK_WEIGHT_W-1:0];
            SEL_MRATE: begin
              shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:NK_RATE_W] <= wr_rate;
              shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_MEN]                  <= wr_new[31];
            end
            SEL_MBURST:
            shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_MBURST_LSB+:NK_BURST_W] <= wr_new[NK_BURST_W-1:0];
            SEL_PRATE: begin
              shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_PRATE_LSB+:NK_RATE_W] <= wr_rate;
              shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_PEN]                  <= wr_new[31];
            end
            SEL_PBURST:
            shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_PBURST_LSB+:NK_BURST_W] <= wr_new[NK_BURST_W-1:0];
            SEL_QUOTA: shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W] <= wr_quota;
            SEL_VC: shadow_q[pi*NK_CFG_PART_W+NK_CFG_P_VC] <= wr_new[0];
            default: ;
          endcase
        end
      end

      // Commit copy of the involved blocks and entries
      if (cm_state_q == CM_COPY) begin
        for (pi = 0; pi < NK_PARTS; pi = pi + 1) begin
          if (cm_mask_q[pi]) begin
            active_q[pi*NK_CFG_PART_W+:NK_CFG_PART_W] <= shadow_q[pi*NK_CFG_PART_W+:NK_CFG_PART_W];
          end
        end
        for (ti = 0; ti < NK_TILES; ti = ti + 1) begin
          if (cm_tiles_q[ti]) begin
            active_q[NK_CFG_TILE_PART_LSB+ti*NK_PART_W+:NK_PART_W] <=
                shadow_q[NK_CFG_TILE_PART_LSB+ti*NK_PART_W+:NK_PART_W];
          end
        end
        if (cm_lhm_q) begin
          active_q[NK_CFG_SAFETY_LSB+:NK_PART_W] <= shadow_q[NK_CFG_SAFETY_LSB+:NK_PART_W];
        end
      end
    end
  end

  // ==========================================================================
  // Commit sequence
  // ==========================================================================

  reg  [ NK_TILES-1:0] start_tiles;
  wire [ NK_PARTS-1:0] start_mask;
  wire [NK_PART_W-1:0] act_safety;
  wire [NK_PART_W-1:0] shd_safety;
  wire                 start_lhm;
  wire                 all_held;

  assign start_mask = wr_data_i[NK_PARTS-1:0];
  assign act_safety = active_q[NK_CFG_SAFETY_LSB+:NK_PART_W];
  assign shd_safety = shadow_q[NK_CFG_SAFETY_LSB+:NK_PART_W];
  assign start_lhm  = start_mask[act_safety] || start_mask[shd_safety];

  always @(*) begin : involved_tiles
    integer t;
    for (t = 0; t < NK_TILES; t = t + 1) begin
      start_tiles[t] = start_mask[active_q[NK_CFG_TILE_PART_LSB+t*NK_PART_W+:NK_PART_W]] ||
                       start_mask[shadow_q[NK_CFG_TILE_PART_LSB+t*NK_PART_W+:NK_PART_W]];
    end
  end

  assign all_held = ((held_i | ~cm_tiles_q) == {NK_TILES{1'b1}}) && (lhm_held_i || !cm_lhm_q) &&
                    ((axi_busy_i & cm_mask_q) == {NK_PARTS{1'b0}});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_state_q <= CM_IDLE;
      cm_mask_q  <= {NK_PARTS{1'b0}};
      cm_last_q  <= {NK_PARTS{1'b0}};
      cm_tiles_q <= {NK_TILES{1'b0}};
      cm_lhm_q   <= 1'b0;
      cm_count_q <= 3'd0;
      cm_done_q  <= 16'd0;
      hold_q     <= {NK_TILES{1'b0}};
      lhm_hold_q <= 1'b0;
      inv_q      <= {NK_TILES{1'b0}};
    end else begin
      inv_q <= {NK_TILES{1'b0}};
      case (cm_state_q)
        CM_IDLE: begin
          if (cm_start) begin
            cm_state_q <= CM_HELD;
            cm_mask_q  <= start_mask;
            cm_last_q  <= start_mask;
            cm_tiles_q <= start_tiles;
            cm_lhm_q   <= start_lhm;
            hold_q     <= start_tiles;
            lhm_hold_q <= start_lhm;
          end
        end
        CM_HELD: begin
          if (all_held) begin
            cm_state_q <= CM_COPY;
          end
        end
        CM_COPY: begin
          cm_state_q <= CM_WAIT;
          cm_count_q <= 3'd0;
        end
        CM_WAIT: begin
          cm_count_q <= cm_count_q + 3'd1;
          if (cm_count_q == DWELL_COPY - 1) begin
            cm_state_q <= CM_INV;
            inv_q      <= cm_tiles_q;
          end
        end
        CM_INV: begin
          cm_state_q <= CM_DONE;
        end
        CM_DONE: begin
          cm_state_q <= CM_IDLE;
          cm_done_q  <= cm_done_q + 16'd1;
          hold_q     <= {NK_TILES{1'b0}};
          lhm_hold_q <= 1'b0;
        end
        default: cm_state_q <= CM_IDLE;
      endcase
    end
  end

  assign busy_o       = cm_state_q != CM_IDLE;
  assign cfg_o        = active_q;
  assign hold_o       = hold_q;
  assign lhm_hold_o   = lhm_hold_q;
  assign icache_inv_o = inv_q;

endmodule
