// ============================================================================
// nk_lane_fifo.v : small flop FIFO for lane micro-operations
// ============================================================================

module nk_lane_fifo (
    clk_i,
    rst_ni,
    push_i,
    push_data_i,
    pop_i,
    head_o,
    full_o,
    empty_o
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;

  localparam PTR_W = $clog2(DEPTH);

  input wire clk_i;
  input wire rst_ni;
  input wire push_i;
  input wire [WIDTH-1:0] push_data_i;
  input wire pop_i;
  output wire [WIDTH-1:0] head_o;
  output wire full_o;
  output wire empty_o;

  wire [DEPTH*WIDTH-1:0] entries;
  reg [PTR_W:0] wr_ptr_q;
  reg [PTR_W:0] rd_ptr_q;

  wire [PTR_W-1:0] wr_idx = wr_ptr_q[PTR_W-1:0];
  wire [PTR_W-1:0] rd_idx = rd_ptr_q[PTR_W-1:0];

  assign head_o  = entries[rd_idx*WIDTH+:WIDTH];
  assign full_o  = (wr_ptr_q[PTR_W] != rd_ptr_q[PTR_W]) && (wr_idx == rd_idx);
  assign empty_o = (wr_ptr_q == rd_ptr_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= {(PTR_W + 1) {1'b0}};
      rd_ptr_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- entries
  // Each entry has its own clock gate, which replaces a load multiplexer on
  // every stored bit.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire clk_entry;
      reg [WIDTH-1:0] data_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (push_i && (wr_idx == entry)),
          .clk_o(clk_entry)
      );

      always @(posedge clk_entry) begin
        data_q <= push_data_i;
      end

      assign entries[entry*WIDTH+:WIDTH] = data_q;
    end
  endgenerate

endmodule
