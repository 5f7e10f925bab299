// ============================================================================
// nk_tile_fence_chk.sv : no lane traffic between drained and fence release
// ============================================================================

module nk_tile_fence_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic fence_req,
    input logic fence_ack,
    input logic alu_valid,
    input logic mac_valid,
    input logic xl_valid,
    input logic ls_rd_valid,
    input logic ls_wr_valid
);

  // The cluster testbench runs a few cycles before its first reset, with
  // every register at a random value, so the check starts with that reset.
  logic armed_q = 1'b0;
  logic drained_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b1;
      drained_q <= 1'b0;
    end else if (!fence_req) begin
      drained_q <= 1'b0;
    end else if (fence_ack) begin
      drained_q <= 1'b1;
    end
  end

  // The copy and the map switch rely on nk_vseq and nk_vlsu staying quiet
  a_quiet_when_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      drained_q |-> !(alu_valid || mac_valid || xl_valid || ls_rd_valid || ls_wr_valid))
  else $error("lane array traffic after nk_vseq answered drained");

endmodule

bind nk_tile nk_tile_fence_chk u_fence_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .fence_req  (fence_req),
    .fence_ack  (fence_ack),
    .alu_valid  (alu_valid),
    .mac_valid  (mac_valid),
    .xl_valid   (xl_valid),
    .ls_rd_valid(ls_rd_valid),
    .ls_wr_valid(ls_wr_valid)
);
