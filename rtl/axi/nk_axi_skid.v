// ============================================================================
// nk_axi_skid.v : two-entry buffer with registered head
// ============================================================================

module nk_axi_skid (
    clk_i,
    rst_ni,
    in_valid_i,
    in_ready_o,
    in_data_i,
    out_valid_o,
    out_ready_i,
    out_data_o
);

  parameter WIDTH = 8;

  input wire clk_i;
  input wire rst_ni;
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [WIDTH-1:0] in_data_i;
  output wire out_valid_o;
  input wire out_ready_i;
  output wire [WIDTH-1:0] out_data_o;

  reg              out_valid_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg  [WIDTH-1:0] skid_data_q;

  wire             push;
  wire             out_free;

  // Input ready comes straight from a flop, so the head can be stalled
  // without a combinational path from out_ready_i to in_ready_o.
  assign in_ready_o = !skid_valid_q;
  assign push       = in_valid_i && !skid_valid_q;
  assign out_free   = !out_valid_q || out_ready_i;

  // ---------------------------------------------------------------- control
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- data
  // Both registers load through clock gates, so neither needs a hold path.
  wire clk_out;
  wire clk_skid;

  nk_clk_gate u_out_gate (
      .clk_i(clk_i),
      .en_i (out_free && (skid_valid_q || push)),
      .clk_o(clk_out)
  );

  nk_clk_gate u_skid_gate (
      .clk_i(clk_i),
      .en_i (!out_free && push),
      .clk_o(clk_skid)
  );

  always @(posedge clk_out) begin
    out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
  end

  always @(posedge clk_skid) begin
    skid_data_q <= in_data_i;
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

endmodule
