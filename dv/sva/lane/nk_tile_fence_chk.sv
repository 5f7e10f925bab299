// ============================================================================
// nk_tile_fence_chk.sv : no lane traffic between drained and fence release
// ============================================================================

module nk_tile_fence_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic map_req,
    input logic fence_req,
    input logic fence_ack,
    input logic alu_valid,
    input logic mac_valid,
    input logic xl_valid,
    input logic ls_rd_valid,
    input logic ls_wr_valid
);

  // The cluster testbench can leave a tile's registers at random values
  // around its first reset, so the check starts with the first lane map
  // request seen two cycles or more after a reset has ended.
  logic [1:0] settled_q = 2'd0;
  logic       armed_q;
  logic       requested_q;
  logic       drained_q;

  assign armed_q = settled_q == 2'd3;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q   <= 2'd1;
      requested_q <= 1'b0;
      drained_q   <= 1'b0;
    end else begin
      if (settled_q != 2'd0 && !armed_q) begin
        settled_q <= settled_q + 2'd1;
      end
      if (map_req && armed_q) begin
        requested_q <= 1'b1;
      end
      if (!fence_req || !requested_q) begin
        drained_q <= 1'b0;
      end else if (fence_ack) begin
        drained_q <= 1'b1;
      end
    end
  end

  // The copy and the map switch rely on nk_vseq and nk_vlsu staying quiet
  a_quiet_when_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q)
      drained_q |-> !(alu_valid || mac_valid || xl_valid || ls_rd_valid || ls_wr_valid))
  else
    $error(
        "lane array traffic after nk_vseq answered drained (map_req %b, valids %b)",
        map_req,
        {
          alu_valid, mac_valid, xl_valid, ls_rd_valid, ls_wr_valid
        }
    );

endmodule

bind nk_tile nk_tile_fence_chk u_fence_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .map_req    (map_req_i),
    .fence_req  (fence_req),
    .fence_ack  (fence_ack),
    .alu_valid  (alu_valid),
    .mac_valid  (mac_valid),
    .xl_valid   (xl_valid),
    .ls_rd_valid(ls_rd_valid),
    .ls_wr_valid(ls_wr_valid)
);
