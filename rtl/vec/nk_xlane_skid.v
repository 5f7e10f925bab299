// ============================================================================
// nk_xlane_skid.v : lane array port with a registered ready
// ============================================================================

module nk_xlane_skid (
    clk_i,
    rst_ni,
    open_i,
    in_valid_i,
    in_ready_o,
    in_data_i,
    out_valid_o,
    out_ready_i,
    out_data_o,
    full_o
);

  parameter WIDTH = 8;

  input wire clk_i;
  input wire rst_ni;
  input wire open_i;
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [WIDTH-1:0] in_data_i;
  output wire out_valid_o;
  input wire out_ready_i;
  output wire [WIDTH-1:0] out_data_o;
  output wire full_o;

  reg ready_q;
  reg full_q;
  reg [WIDTH-1:0] data_q;

  // ---------------------------------------------------------------- control
  // A transfer passes straight through when the lanes take it. Otherwise it
  // waits in the register, and the ready flip-flop stays low until the
  // register has gone out, so ready never follows the lanes in its cycle.
  wire take = in_valid_i && ready_q;
  wire full_next = full_q ? !out_ready_i : (take && !out_ready_i);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      full_q  <= 1'b0;
    end else begin
      ready_q <= !full_next && open_i;
      full_q  <= full_next;
    end
  end

  // ---------------------------------------------------------------- data
  wire data_clk;

  nk_clk_gate u_gate (
      .clk_i(clk_i),
      .en_i (take && !out_ready_i),
      .clk_o(data_clk)
  );

  always @(posedge data_clk) begin
    data_q <= in_data_i;
  end

  assign in_ready_o  = ready_q;
  assign out_valid_o = full_q || take;
  assign out_data_o  = full_q ? data_q : in_data_i;
  assign full_o      = full_q;

endmodule
