// ============================================================================
// nk_sync.v : two-flop level synchronizer
// ============================================================================

module nk_sync (
  clk_i,
  rst_ni,
  d_i,
  q_o
);

  parameter RESET_VALUE = 1'b0;

  input  wire clk_i;
  input  wire rst_ni;
  input  wire d_i;
  output wire q_o;

  reg meta_q;
  reg sync_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= RESET_VALUE;
      sync_q <= RESET_VALUE;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

endmodule
