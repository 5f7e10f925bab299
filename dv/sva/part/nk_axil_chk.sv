// ============================================================================
// nk_axil_chk.sv : AXI4-Lite protocol checker, slave side
// ============================================================================

module nk_axil_chk #(
    parameter int ADDR_W = 16
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [ADDR_W-1:0] awaddr,
    input logic              awvalid,
    input logic              awready,
    input logic [      31:0] wdata,
    input logic [       3:0] wstrb,
    input logic              wvalid,
    input logic              wready,
    input logic [       1:0] bresp,
    input logic              bvalid,
    input logic              bready,
    input logic [ADDR_W-1:0] araddr,
    input logic              arvalid,
    input logic              arready,
    input logic [      31:0] rdata,
    input logic [       1:0] rresp,
    input logic              rvalid,
    input logic              rready
);

  // ---------------------------------------------------------------- master side
  aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));
  w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ));
  ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

  // ---------------------------------------------------------------- slave side
  b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ));

  // Address and data of a write are taken together
  aw_with_w :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (awvalid && awready) == (wvalid && wready));

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_not_ready : assert (!awready && !wready && !arready && !bvalid && !rvalid);
    end
  end

  // One transaction at a time
  int open_count;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      open_count = 0;
    end else begin
      if (awvalid && awready) open_count++;
      if (arvalid && arready) open_count++;
      if (bvalid && bready) open_count--;
      if (rvalid && rready) open_count--;
      one_open :
      assert (open_count >= 0 && open_count <= 1)
      else $error("%0d configuration transactions open", open_count);
    end
  end

endmodule
