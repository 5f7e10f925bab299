// ============================================================================
// nk_lane_wrq.v : in-order write-back queue of one lane unit
// ============================================================================

module nk_lane_wrq (
    clk_i,
    rst_ni,
    push_i,
    push_we_i,
    push_addr_i,
    push_data_i,
    push_sat_i,
    count_o,
    wreq_o,
    waddr_o,
    wdata_o,
    wgnt_i,
    done_o,
    done_sat_o
);

  `include "nk_vec.vh"

  parameter DEPTH = 4;
  parameter WORDS = 1;

  localparam PTR_W = $clog2(DEPTH);

  input wire clk_i;
  input wire rst_ni;
  input wire push_i;
  input wire [WORDS-1:0] push_we_i;
  input wire [NK_LN_ADDR_W-1:0] push_addr_i;
  input wire [WORDS*NK_LANE_W-1:0] push_data_i;
  input wire push_sat_i;
  output wire [PTR_W:0] count_o;
  output wire [WORDS-1:0] wreq_o;
  output wire [WORDS*NK_LN_ADDR_W-1:0] waddr_o;
  output wire [WORDS*NK_LANE_W-1:0] wdata_o;
  input wire [WORDS-1:0] wgnt_i;
  output reg done_o;
  output reg done_sat_o;

  wire [   DEPTH*NK_LN_ADDR_W-1:0] addr_all;
  wire [DEPTH*WORDS*NK_LANE_W-1:0] data_all;
  reg  [                DEPTH-1:0] sat_q;
  reg  [          DEPTH*WORDS-1:0] left_q;
  reg  [                  PTR_W:0] wr_ptr_q;
  reg  [                  PTR_W:0] rd_ptr_q;

  wire [                PTR_W-1:0] wr_idx;
  wire [                PTR_W-1:0] rd_idx;
  wire                             head_valid;
  wire [                WORDS-1:0] head_left;
  wire                             pop;

  assign wr_idx     = wr_ptr_q[PTR_W-1:0];
  assign rd_idx     = rd_ptr_q[PTR_W-1:0];
  assign head_valid = (rd_ptr_q != wr_ptr_q);
  assign head_left  = left_q[rd_idx*WORDS+:WORDS] & ~wgnt_i;
  assign count_o    = wr_ptr_q - rd_ptr_q;

  // ---------------------------------------------------------------- head entry
  // The read pointer is decoded into one select per entry, so each head bit
  // is one AND-OR over the entries rather than a multiplexer tree steered
  // by the pointer bits.
  wire    [          DEPTH-1:0] head_row;
  reg     [   NK_LN_ADDR_W-1:0] head_addr;
  reg     [WORDS*NK_LANE_W-1:0] head_data;
  integer                       pick;

  always @* begin
    head_addr = {NK_LN_ADDR_W{1'b0}};
    head_data = {(WORDS * NK_LANE_W) {1'b0}};
    for (pick = 0; pick < DEPTH; pick = pick + 1) begin
      head_addr = head_addr |
          (addr_all[pick*NK_LN_ADDR_W+:NK_LN_ADDR_W] & {NK_LN_ADDR_W{head_row[pick]}});
      head_data = head_data |
          (data_all[pick*WORDS*NK_LANE_W+:WORDS*NK_LANE_W] & {(WORDS * NK_LANE_W) {head_row[pick]}});
    end
  end

  // ---------------------------------------------------------------- bank requests of the head entry
  // Word w of an entry goes to the base address with w in its low bits.
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [NK_LN_ADDR_W-1:0] LOW = word;
      assign waddr_o[word*NK_LN_ADDR_W+:NK_LN_ADDR_W] = head_addr | LOW;
    end
  endgenerate

  assign wreq_o  = head_valid ? left_q[rd_idx*WORDS+:WORDS] : {WORDS{1'b0}};
  assign wdata_o = head_data;
  assign pop     = head_valid && (head_left == {WORDS{1'b0}});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= {(PTR_W + 1) {1'b0}};
      rd_ptr_q   <= {(PTR_W + 1) {1'b0}};
      done_o     <= 1'b0;
      done_sat_o <= 1'b0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      done_o     <= pop;
      done_sat_o <= pop && sat_q[rd_idx];
    end
  end

  // ---------------------------------------------------------------- entries
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q  <= {DEPTH{1'b0}};
      left_q <= {(DEPTH * WORDS) {1'b0}};
    end else begin
      if (head_valid) begin
        left_q[rd_idx*WORDS+:WORDS] <= head_left;
      end
      if (push_i) begin
        sat_q[wr_idx]               <= push_sat_i;
        left_q[wr_idx*WORDS+:WORDS] <= push_we_i;
      end
    end
  end

  // Each entry has its own clock gate, which replaces a load multiplexer on
  // every stored bit.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire                       clk_entry;
      reg  [   NK_LN_ADDR_W-1:0] addr_q;
      reg  [WORDS*NK_LANE_W-1:0] data_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (push_i && (wr_idx == entry)),
          .clk_o(clk_entry)
      );

      always @(posedge clk_entry) begin
        addr_q <= push_addr_i;
        data_q <= push_data_i;
      end

      assign addr_all[entry*NK_LN_ADDR_W+:NK_LN_ADDR_W] = addr_q;
      assign data_all[entry*WORDS*NK_LANE_W+:WORDS*NK_LANE_W] = data_q;
      assign head_row[entry] = (rd_idx == entry);
    end
  endgenerate

endmodule
