// ============================================================================
// nk_clk_sel.v : glitch-free selector of functional and test clock
// ============================================================================

module nk_clk_sel (
  clk_i,
  clk_test_i,
  rst_ni,
  sel_test_i,
  on_test_o,
  clk_o
);

  input  wire clk_i;
  input  wire clk_test_i;
  input  wire rst_ni;
  input  wire sel_test_i;
  output wire on_test_o;
  output wire clk_o;

  wire func_req;
  wire func_on;
  wire test_req;
  wire test_on;
  wire func_gated;
  wire test_gated;

  // ---------------------------------------------------------------- break before make
  // Each branch turns on only after the other has been seen off in its own domain.
  assign func_req = !sel_test_i && !test_on;
  assign test_req = sel_test_i && !func_on;

  nk_sync #(
    .RESET_VALUE(1'b1)
  ) u_func_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .d_i   (func_req),
    .q_o   (func_on)
  );

  nk_sync #(
    .RESET_VALUE(1'b0)
  ) u_test_sync (
    .clk_i (clk_test_i),
    .rst_ni(rst_ni),
    .d_i   (test_req),
    .q_o   (test_on)
  );

  // ---------------------------------------------------------------- gates
  nk_clk_gate u_func_gate (
    .clk_i(clk_i),
    .en_i (func_on),
    .clk_o(func_gated)
  );

  nk_clk_gate u_test_gate (
    .clk_i(clk_test_i),
    .en_i (test_on),
    .clk_o(test_gated)
  );

  assign clk_o     = func_gated | test_gated;
  assign on_test_o = test_on;

endmodule
