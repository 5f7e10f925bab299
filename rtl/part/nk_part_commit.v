// ============================================================================
// nk_part_commit.v : shadow and active partition tables, commit sequence
// ============================================================================

module nk_part_commit (
    clk_i,
    rst_ni,
    wr_valid_i,
    wr_addr_i,
    wr_data_i,
    wr_strb_i,
    rd_addr_i,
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
  input wire [NK_CSR_ADDR_W-1:0] wr_addr_i;
  input wire [31:0] wr_data_i;
  input wire [3:0] wr_strb_i;
  input wire [NK_CSR_ADDR_W-1:0] rd_addr_i;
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

  // Read one register image of a table.
  function [31:0] image;
    input [NK_CFG_W-1:0] table_bits;
    input [3:0] sel;
    input [1:0] part;
    input [2:0] win;
    integer blk;
    integer wb;
    begin
      blk   = part * NK_CFG_PART_W;
      wb    = blk + win * NK_CFG_WIN_W;
      image = 32'd0;
      case (sel)
        SEL_TILE_PART: image = table_bits[NK_CFG_TILE_PART_LSB+:TILE_W];
        SEL_SAFETY:    image[NK_PART_W-1:0] = table_bits[NK_CFG_SAFETY_LSB+:NK_PART_W];
        SEL_BASE:      image[NK_PAGE_W-1:0] = table_bits[wb+NK_WIN_BASE_LSB+:NK_PAGE_W];
        SEL_LIMIT:     image[NK_PAGE_W-1:0] = table_bits[wb+NK_WIN_LIMIT_LSB+:NK_PAGE_W];
        SEL_PERM:      image[2:0] = table_bits[wb+NK_WIN_PERM_LSB+:3];
        SEL_WEIGHT:    image[NK_WEIGHT_W-1:0] = table_bits[blk+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W];
        SEL_MRATE: begin
          image[NK_RATE_W-1:0] = table_bits[blk+NK_CFG_P_MRATE_LSB+:NK_RATE_W];
          image[31]            = table_bits[blk+NK_CFG_P_MEN];
        end
        SEL_MBURST:    image[NK_BURST_W-1:0] = table_bits[blk+NK_CFG_P_MBURST_LSB+:NK_BURST_W];
        SEL_PRATE: begin
          image[NK_RATE_W-1:0] = table_bits[blk+NK_CFG_P_PRATE_LSB+:NK_RATE_W];
          image[31]            = table_bits[blk+NK_CFG_P_PEN];
        end
        SEL_PBURST:    image[NK_BURST_W-1:0] = table_bits[blk+NK_CFG_P_PBURST_LSB+:NK_BURST_W];
        SEL_QUOTA:     image[NK_QUOTA_W-1:0] = table_bits[blk+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W];
        SEL_VC:        image[0] = table_bits[blk+NK_CFG_P_VC];
        default:       image = 32'd0;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------- commit state
  reg  [         2:0] cm_state_q;
  reg  [NK_PARTS-1:0] cm_mask_q;
  reg  [NK_PARTS-1:0] cm_last_q;
  reg  [NK_TILES-1:0] cm_tiles_q;
  reg                 cm_lhm_q;
  reg  [         2:0] cm_count_q;
  reg  [        15:0] cm_done_q;
  reg  [NK_TILES-1:0] hold_q;
  reg                 lhm_hold_q;
  reg  [NK_TILES-1:0] inv_q;

  // ---------------------------------------------------------------- read port
  wire [         9:0] rd_dec;
  wire [         3:0] rd_sel;
  wire [        31:0] rd_image;
  reg  [        31:0] rd_data;

  assign rd_dec   = decode(rd_addr_i);
  assign rd_sel   = rd_dec[3:0];
  assign rd_image = image(rd_dec[9] ? active_q : shadow_q, rd_sel, rd_dec[8:7], rd_dec[6:4]);

  always @(*) begin
    if (rd_sel == SEL_STATUS) begin
      rd_data = {cm_done_q, 8'd0, cm_last_q, 3'd0, cm_state_q != CM_IDLE};
    end else begin
      rd_data = rd_image;
    end
  end

  assign rd_hit_o  = rd_sel != SEL_NONE;
  assign rd_data_o = rd_data;

  // ---------------------------------------------------------------- write port
  wire    [ 9:0] wr_dec;
  wire    [ 3:0] wr_sel;
  wire    [ 1:0] wr_part;
  wire    [ 2:0] wr_win;
  wire    [31:0] wr_old;
  reg     [31:0] wr_new;
  wire           wr_shadow;
  integer        wr_blk;
  integer        wr_wb;

  assign wr_dec    = decode(wr_addr_i);
  assign wr_sel    = wr_dec[3:0];
  assign wr_part   = wr_dec[8:7];
  assign wr_win    = wr_dec[6:4];
  assign wr_shadow = wr_valid_i && !wr_dec[9];
  assign wr_old    = image(shadow_q, wr_sel, wr_part, wr_win);

  always @(*) begin : write_merge
    integer b;
    for (b = 0; b < 4; b = b + 1) begin
      wr_new[b*8+:8] = wr_strb_i[b] ? wr_data_i[b*8+:8] : wr_old[b*8+:8];
    end
    wr_blk = wr_part * NK_CFG_PART_W;
    wr_wb  = wr_blk + wr_win * NK_CFG_WIN_W;
  end

  wire cm_start;

  assign cm_start = wr_shadow && wr_sel == SEL_COMMIT && cm_state_q == CM_IDLE && wr_strb_i[0];

  // ==========================================================================
  // Tables
  // ==========================================================================

  // Active table after the copy
  reg [NK_CFG_W-1:0] active_copy;

  always @(*) begin : copy_merge
    integer p;
    integer t;
    active_copy = active_q;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      if (cm_mask_q[p]) begin
        active_copy[p*NK_CFG_PART_W+:NK_CFG_PART_W] = shadow_q[p*NK_CFG_PART_W+:NK_CFG_PART_W];
      end
    end
    for (t = 0; t < NK_TILES; t = t + 1) begin
      if (cm_tiles_q[t]) begin
        active_copy[NK_CFG_TILE_PART_LSB+t*NK_PART_W+:NK_PART_W] =
            shadow_q[NK_CFG_TILE_PART_LSB+t*NK_PART_W+:NK_PART_W];
      end
    end
    if (cm_lhm_q) begin
      active_copy[NK_CFG_SAFETY_LSB+:NK_PART_W] = shadow_q[NK_CFG_SAFETY_LSB+:NK_PART_W];
    end
  end


  always @(posedge clk_i or negedge rst_ni) begin : table_regs
    integer p;
    if (!rst_ni) begin
      shadow_q <= {NK_CFG_W{1'b0}};
      active_q <= {NK_CFG_W{1'b0}};
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        shadow_q[p*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W] <= NK_RST_WEIGHT;
        shadow_q[p*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W]   <= NK_RST_QUOTA;
        active_q[p*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W] <= NK_RST_WEIGHT;
        active_q[p*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W]   <= NK_RST_QUOTA;
      end
      shadow_q[NK_WIN_LIMIT_LSB+:NK_PAGE_W] <= NK_RST_WIN0_LIMIT;
      shadow_q[NK_WIN_PERM_LSB+:3]          <= 3'b111;
      active_q[NK_WIN_LIMIT_LSB+:NK_PAGE_W] <= NK_RST_WIN0_LIMIT;
      active_q[NK_WIN_PERM_LSB+:3]          <= 3'b111;
    end else begin

      // Shadow writes
      if (wr_shadow) begin
        case (wr_sel)
          SEL_TILE_PART: shadow_q[NK_CFG_TILE_PART_LSB+:TILE_W] <= wr_new;
          SEL_SAFETY: shadow_q[NK_CFG_SAFETY_LSB+:NK_PART_W] <= wr_new[NK_PART_W-1:0];
          SEL_BASE: shadow_q[wr_wb+NK_WIN_BASE_LSB+:NK_PAGE_W] <= wr_new[NK_PAGE_W-1:0];
          SEL_LIMIT: shadow_q[wr_wb+NK_WIN_LIMIT_LSB+:NK_PAGE_W] <= wr_new[NK_PAGE_W-1:0];
          SEL_PERM: shadow_q[wr_wb+NK_WIN_PERM_LSB+:3] <= wr_new[2:0];
          SEL_WEIGHT: shadow_q[wr_blk+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W] <= wr_new[NK_WEIGHT_W-1:0];
          SEL_MRATE: begin
            shadow_q[wr_blk+NK_CFG_P_MRATE_LSB+:NK_RATE_W] <= wr_new[NK_RATE_W-1:0];
            shadow_q[wr_blk+NK_CFG_P_MEN]                  <= wr_new[31];
          end
          SEL_MBURST: shadow_q[wr_blk+NK_CFG_P_MBURST_LSB+:NK_BURST_W] <= wr_new[NK_BURST_W-1:0];
          SEL_PRATE: begin
            shadow_q[wr_blk+NK_CFG_P_PRATE_LSB+:NK_RATE_W] <= wr_new[NK_RATE_W-1:0];
            shadow_q[wr_blk+NK_CFG_P_PEN]                  <= wr_new[31];
          end
          SEL_PBURST: shadow_q[wr_blk+NK_CFG_P_PBURST_LSB+:NK_BURST_W] <= wr_new[NK_BURST_W-1:0];
          SEL_QUOTA: shadow_q[wr_blk+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W] <= wr_new[NK_QUOTA_W-1:0];
          SEL_VC: shadow_q[wr_blk+NK_CFG_P_VC] <= wr_new[0];
          default: ;
        endcase
      end

      if (cm_state_q == CM_COPY) begin
        active_q <= active_copy;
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

  assign start_mask = wr_new[NK_PARTS-1:0];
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
