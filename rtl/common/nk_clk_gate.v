// ============================================================================
// nk_clk_gate.v : latch-based clock gate
// ============================================================================

module nk_clk_gate (
  clk_i,
  en_i,
  clk_o
);

  input  wire clk_i;
  input  wire en_i;
  output wire clk_o;

`ifdef NK_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
    .CLK (clk_i),
    .ENA (en_i),
    .SE  (1'b0),
    .GCLK(clk_o)
  );
`else
  // Enable latch, transparent while the clock is low. This is the one
  // intended latch of the design; elab allows it in this module only.
  reg en_latch;

  /* verilator lint_off LATCH */
  always @(clk_i or en_i) begin
    if (!clk_i) begin
      en_latch = en_i;
    end
  end
  /* verilator lint_on LATCH */

  assign clk_o = clk_i & en_latch;
`endif

endmodule
