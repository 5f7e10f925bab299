// ============================================================================
// nk_core_icache.v : 16 KiB two-way instruction cache with line refill
// ============================================================================

module nk_core_icache (
    clk_i,
    rst_ni,
    rd_en_i,
    rd_index_i,
    lk_valid_i,
    lk_line_i,
    lk_slot_i,
    lk_hit_o,
    lk_fault_o,
    lk_insn_o,
    miss_ok_i,
    busy_o,
    inval_i,
    hold_i,
    outstanding_o,
    ireq_valid_o,
    ireq_ready_i,
    ireq_addr_o,
    ireq_fault_i,
    irsp_valid_i,
    irsp_beat_i,
    irsp_data_i,
    irsp_err_i
);

  `include "nk_addr.vh"

  // ---------------------------------------------------------------- geometry
  localparam WAYS = 2;
  localparam SETS = 128;
  localparam SET_W = 7;
  localparam BEATS = 4;
  localparam BEAT_W = 2;
  localparam ROW_W = 128;
  localparam DATA_IDX = SET_W + BEAT_W;
  localparam TAG_LSB = NK_BLOCK_LSB + SET_W;
  localparam TAG_W = NK_PADDR_W - TAG_LSB;

  // ---------------------------------------------------------------- refill states
  localparam [1:0] RF_IDLE = 2'd0;
  localparam [1:0] RF_REQ = 2'd1;
  localparam [1:0] RF_FILL = 2'd2;

  localparam [BEAT_W-1:0] LAST_BEAT = 2'd3;

  input wire clk_i;
  input wire rst_ni;
  input wire rd_en_i;
  input wire [DATA_IDX-1:0] rd_index_i;
  input wire lk_valid_i;
  input wire [NK_PADDR_W-1:NK_BLOCK_LSB] lk_line_i;
  input wire [1:0] lk_slot_i;
  output wire lk_hit_o;
  output wire lk_fault_o;
  output reg [31:0] lk_insn_o;
  input wire miss_ok_i;
  output wire busy_o;
  input wire inval_i;
  input wire hold_i;
  output wire outstanding_o;
  output wire ireq_valid_o;
  input wire ireq_ready_i;
  output wire [NK_PADDR_W-1:0] ireq_addr_o;
  input wire ireq_fault_i;
  input wire irsp_valid_i;
  input wire [BEAT_W-1:0] irsp_beat_i;
  input wire [ROW_W-1:0] irsp_data_i;
  input wire irsp_err_i;

  // ---------------------------------------------------------------- state
  reg [1:0] rf_state_q;
  reg [NK_PADDR_W-1:NK_BLOCK_LSB] rf_line_q;
  reg rf_way_q;
  reg rf_err_q;
  reg rf_stale_q;
  reg [SETS-1:0] valid_q[0:WAYS-1];
  reg next_way_q;
  reg fault_valid_q;

  wire [SET_W-1:0] lk_set = lk_line_i[NK_BLOCK_LSB+:SET_W];
  wire [SET_W-1:0] rf_set = rf_line_q[NK_BLOCK_LSB+:SET_W];
  wire [TAG_W-1:0] lk_tag = lk_line_i[NK_PADDR_W-1:TAG_LSB];

  // ---------------------------------------------------------------- arrays
  // Both ways' tags share one RAM word so that the tags fit one macro. The
  // RAM has no write mask, so a refill writes back the other way's tag as it
  // was read at the miss; the set is not read or written in between.
  wire fill_we = (rf_state_q == RF_FILL) && irsp_valid_i;
  wire fill_last = fill_we && (irsp_beat_i == LAST_BEAT);
  wire rd_ok = rd_en_i && (rf_state_q == RF_IDLE);
  wire [ROW_W-1:0] data_rd[0:WAYS-1];
  wire [WAYS*TAG_W-1:0] tag_word;
  wire [TAG_W-1:0] tag_rd[0:WAYS-1];
  wire [WAYS-1:0] way_hit;
  reg [TAG_W-1:0] rf_keep_q;

  wire [TAG_W-1:0] new_tag = rf_line_q[NK_PADDR_W-1:TAG_LSB];
  wire [WAYS*TAG_W-1:0] tag_wdata = rf_way_q ? {new_tag, rf_keep_q} : {rf_keep_q, new_tag};

  nk_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(WAYS * TAG_W)
  ) u_tag (
      .clk_i  (clk_i),
      .en_i   (rd_ok || fill_last),
      .we_i   (fill_last),
      .addr_i (fill_last ? rf_set : rd_index_i[DATA_IDX-1:BEAT_W]),
      .wdata_i(tag_wdata),
      .rdata_o(tag_word)
  );

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire way_fill = fill_we && (rf_way_q == w);

      nk_ram_sp #(
          .DEPTH(SETS * BEATS),
          .WIDTH(ROW_W)
      ) u_data (
          .clk_i  (clk_i),
          .en_i   (rd_ok || way_fill),
          .we_i   (way_fill),
          .addr_i (way_fill ? {rf_set, irsp_beat_i} : rd_index_i),
          .wdata_i(irsp_data_i),
          .rdata_o(data_rd[w])
      );

      assign tag_rd[w]  = tag_word[w*TAG_W+:TAG_W];
      assign way_hit[w] = valid_q[w][lk_set] && (tag_rd[w] == lk_tag);
    end
  endgenerate

  // ---------------------------------------------------------------- lookup
  wire [ROW_W-1:0] row = way_hit[1] ? data_rd[1] : data_rd[0];

  always @(*) begin
    case (lk_slot_i)
      2'd0:    lk_insn_o = row[31:0];
      2'd1:    lk_insn_o = row[63:32];
      2'd2:    lk_insn_o = row[95:64];
      default: lk_insn_o = row[127:96];
    endcase
  end

  assign lk_hit_o   = lk_valid_i && (way_hit != {WAYS{1'b0}});
  assign lk_fault_o = lk_valid_i && fault_valid_q && (rf_line_q == lk_line_i);

  // ---------------------------------------------------------------- refill
  wire miss_start = (rf_state_q == RF_IDLE) && lk_valid_i && !lk_hit_o && !lk_fault_o &&
                    miss_ok_i && !hold_i && !inval_i;
  // An invalid way is filled first; otherwise the ways take turns.
  wire victim = !valid_q[0][lk_set] ? 1'b0 : !valid_q[1][lk_set] ? 1'b1 : next_way_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_state_q    <= RF_IDLE;
      rf_way_q      <= 1'b0;
      rf_err_q      <= 1'b0;
      rf_stale_q    <= 1'b0;
      fault_valid_q <= 1'b0;
    end else begin
      case (rf_state_q)
        RF_IDLE: begin
          if (miss_start) begin
            rf_state_q    <= RF_REQ;
            rf_way_q      <= victim;
            rf_err_q      <= 1'b0;
            rf_stale_q    <= 1'b0;
            fault_valid_q <= 1'b0;
          end
        end

        RF_REQ: begin
          if (ireq_ready_i) begin
            if (ireq_fault_i) begin
              rf_state_q    <= RF_IDLE;
              fault_valid_q <= !rf_stale_q && !inval_i;
            end else begin
              rf_state_q <= RF_FILL;
            end
          end
        end

        default: begin
          if (fill_we) begin
            rf_err_q <= rf_err_q || irsp_err_i;
          end
          if (fill_last) begin
            rf_state_q    <= RF_IDLE;
            fault_valid_q <= (rf_err_q || irsp_err_i) && !rf_stale_q && !inval_i;
          end
        end
      endcase

      if (inval_i) begin
        fault_valid_q <= 1'b0;
        if (rf_state_q != RF_IDLE) begin
          rf_stale_q <= 1'b1;
        end
      end
    end
  end

  // The line of the last miss also names the line of a fault, because a new
  // miss clears the fault. Both registers are read only while a refill or a
  // fault is valid, so they are not reset.
  wire clk_miss;

  nk_clk_gate u_miss_gate (
      .clk_i(clk_i),
      .en_i (miss_start),
      .clk_o(clk_miss)
  );

  always @(posedge clk_miss) begin
    rf_line_q <= lk_line_i;
    rf_keep_q <= victim ? tag_rd[0] : tag_rd[1];
  end

  // ---------------------------------------------------------------- valid and replacement
  // The victim way is invalidated when its refill starts, because a refill
  // that ends in error leaves part of the old line overwritten.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= {SETS{1'b0}};
      valid_q[1] <= {SETS{1'b0}};
      next_way_q <= 1'b0;
    end else begin
      if (inval_i) begin
        valid_q[0] <= {SETS{1'b0}};
        valid_q[1] <= {SETS{1'b0}};
      end else begin
        if (miss_start) begin
          valid_q[victim][lk_set] <= 1'b0;
        end
        if (fill_last && !rf_err_q && !irsp_err_i && !rf_stale_q) begin
          valid_q[rf_way_q][rf_set] <= 1'b1;
        end
      end

      if (fill_last) begin
        next_way_q <= !next_way_q;
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  assign busy_o        = (rf_state_q != RF_IDLE);
  assign outstanding_o = (rf_state_q != RF_IDLE);
  assign ireq_valid_o  = (rf_state_q == RF_REQ);
  assign ireq_addr_o   = {rf_line_q, {NK_BLOCK_LSB{1'b0}}};

endmodule
