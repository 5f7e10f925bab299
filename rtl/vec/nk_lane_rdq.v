// ============================================================================
// nk_lane_rdq.v : operand read queue in front of the VRF banks
// ============================================================================

module nk_lane_rdq (
    clk_i,
    rst_ni,
    push_i,
    push_addr_i,
    push_fill_i,
    push_data_i,
    req_o,
    req_addr_o,
    gnt_i,
    bank_rdata_i,
    head_valid_o,
    head_data_o,
    pop_i,
    full_o,
    empty_o
);

  `include "nk_vec.vh"

  parameter DEPTH = 4;
  parameter FILL = 0;

  localparam PTR_W = $clog2(DEPTH);

  input wire clk_i;
  input wire rst_ni;
  input wire push_i;
  input wire [NK_LN_ADDR_W-1:0] push_addr_i;
  input wire push_fill_i;
  input wire [NK_LANE_W-1:0] push_data_i;
  output wire req_o;
  output wire [NK_LN_ADDR_W-1:0] req_addr_o;
  input wire gnt_i;
  input wire [NK_VRF_BANKS*NK_LANE_W-1:0] bank_rdata_i;
  output wire head_valid_o;
  output wire [NK_LANE_W-1:0] head_data_o;
  input wire pop_i;
  output wire full_o;
  output wire empty_o;

  wire [DEPTH*NK_LN_ADDR_W-1:0] addr_all;
  wire [   DEPTH*NK_LANE_W-1:0] data_all;
  reg  [             DEPTH-1:0] ready_q;
  reg  [             DEPTH-1:0] filled_q;
  reg  [               PTR_W:0] wr_ptr_q;
  reg  [               PTR_W:0] req_ptr_q;
  reg  [               PTR_W:0] rd_ptr_q;
  reg                           ret_valid_q;
  reg  [             PTR_W-1:0] ret_idx_q;
  reg  [      NK_VRF_BANKS-1:0] ret_bank_q;

  wire [             PTR_W-1:0] wr_idx;
  wire [             PTR_W-1:0] req_idx;
  wire [             PTR_W-1:0] rd_idx;
  wire [         NK_LANE_W-1:0] ret_data;
  wire                          ret_at_head;
  wire                          push_fill;

  assign wr_idx = wr_ptr_q[PTR_W-1:0];
  assign req_idx = req_ptr_q[PTR_W-1:0];
  assign rd_idx = rd_ptr_q[PTR_W-1:0];

  // Entries pushed with their data skip the bank; only some queues take them.
  assign push_fill = (FILL != 0) && push_i && push_fill_i;

  // ---------------------------------------------------------------- returned word
  // The bank of a read is kept one-hot, so the return select is one AND-OR
  // level instead of a binary multiplexer tree on every bit.
  reg     [NK_LANE_W-1:0] ret_pick;
  integer                 bank;

  always @* begin
    ret_pick = {NK_LANE_W{1'b0}};
    for (bank = 0; bank < NK_VRF_BANKS; bank = bank + 1) begin
      ret_pick = ret_pick |
          (bank_rdata_i[bank*NK_LANE_W+:NK_LANE_W] & {NK_LANE_W{ret_bank_q[bank]}});
    end
  end

  assign ret_data = ret_pick;

  // ---------------------------------------------------------------- bank request
  // With no older entry waiting, an entry asks for its bank in the cycle it
  // is pushed, so its data can reach the head one cycle later.
  wire req_pending = (req_ptr_q != wr_ptr_q);
  wire req_skip = req_pending ? filled_q[req_idx] : push_fill;

  assign req_o      = req_pending ? !filled_q[req_idx] : (push_i && !push_fill);
  assign req_addr_o = req_pending ? addr_all[req_idx*NK_LN_ADDR_W+:NK_LN_ADDR_W] : push_addr_i;

  // ---------------------------------------------------------------- head, bypassed from the bank in the return cycle
  // The head is one AND-OR over the entries that hold their data and the
  // returned word.
  wire    [    DEPTH-1:0] head_row;
  reg     [NK_LANE_W-1:0] head_pick;
  integer                 pick;

  always @* begin
    head_pick = ret_data & {NK_LANE_W{!ready_q[rd_idx]}};
    for (pick = 0; pick < DEPTH; pick = pick + 1) begin
      head_pick = head_pick | (data_all[pick*NK_LANE_W+:NK_LANE_W] & {NK_LANE_W{head_row[pick]}});
    end
  end

  assign ret_at_head  = ret_valid_q && (ret_idx_q == rd_idx);
  assign head_valid_o = ready_q[rd_idx] || ret_at_head;
  assign head_data_o  = head_pick;
  assign empty_o      = (rd_ptr_q == wr_ptr_q);
  assign full_o       = (rd_ptr_q[PTR_W] != wr_ptr_q[PTR_W]) && (rd_idx == wr_idx);

  // ---------------------------------------------------------------- pointers
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= {(PTR_W + 1) {1'b0}};
      req_ptr_q   <= {(PTR_W + 1) {1'b0}};
      rd_ptr_q    <= {(PTR_W + 1) {1'b0}};
      ret_valid_q <= 1'b0;
      ret_idx_q   <= {PTR_W{1'b0}};
      ret_bank_q  <= {NK_VRF_BANKS{1'b0}};
      ready_q     <= {DEPTH{1'b0}};
      filled_q    <= {DEPTH{1'b0}};
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (gnt_i || req_skip) begin
        req_ptr_q <= req_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ret_valid_q <= gnt_i;
      if (gnt_i) begin
        ret_idx_q  <= req_idx;
        ret_bank_q <= {{(NK_VRF_BANKS - 1) {1'b0}}, 1'b1} << req_addr_o[2:0];
      end
      if (ret_valid_q && !(pop_i && ret_at_head)) begin
        ready_q[ret_idx_q] <= 1'b1;
      end
      if (pop_i) begin
        ready_q[rd_idx] <= 1'b0;
      end
      if (push_i) begin
        ready_q[wr_idx]  <= push_fill;
        filled_q[wr_idx] <= push_fill;
      end
    end
  end

  // ---------------------------------------------------------------- storage
  // Every entry has clock gates for its address and its data, which replace
  // a load multiplexer on every stored bit.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire                    push_here = push_i && (wr_idx == entry);
      wire                    fill_here = push_fill && (wr_idx == entry);
      wire                    ret_here = ret_valid_q && (ret_idx_q == entry);
      wire                    clk_addr;
      wire                    clk_data;
      reg  [NK_LN_ADDR_W-1:0] addr_q;
      reg  [   NK_LANE_W-1:0] data_q;

      nk_clk_gate u_addr_gate (
          .clk_i(clk_i),
          .en_i (push_here),
          .clk_o(clk_addr)
      );

      nk_clk_gate u_data_gate (
          .clk_i(clk_i),
          .en_i (fill_here || ret_here),
          .clk_o(clk_data)
      );

      always @(posedge clk_addr) begin
        addr_q <= push_addr_i;
      end

      always @(posedge clk_data) begin
        data_q <= fill_here ? push_data_i : ret_data;
      end

      assign addr_all[entry*NK_LN_ADDR_W+:NK_LN_ADDR_W] = addr_q;
      assign data_all[entry*NK_LANE_W+:NK_LANE_W] = data_q;
      assign head_row[entry] = (rd_idx == entry) && ready_q[entry];
    end
  endgenerate

endmodule
