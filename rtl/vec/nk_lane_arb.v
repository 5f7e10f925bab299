// ============================================================================
// nk_lane_arb.v : round-robin arbiter for VRF bank ports
// ============================================================================

module nk_lane_arb (
    clk_i,
    rst_ni,
    req_i,
    gnt_o
);

  parameter N = 4;

  input wire clk_i;
  input wire rst_ni;
  input wire [N-1:0] req_i;
  output wire [N-1:0] gnt_o;

  reg  [N-1:0] above_q;
  wire [N-1:0] req_above;
  wire [N-1:0] pick;

  // ---------------------------------------------------------------- lowest request above the last grant
  assign req_above = req_i & above_q;
  assign pick      = (|req_above) ? req_above : req_i;
  assign gnt_o     = pick & (~pick + {{(N - 1) {1'b0}}, 1'b1});

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= {N{1'b1}};
    end else if (|req_i) begin
      above_q <= ~(gnt_o | (gnt_o -{{(N - 1) {1'b0}}, 1'b1}));
    end
  end

endmodule
