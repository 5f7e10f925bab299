// ============================================================================
// nk_axi4_chk.sv : AXI4 protocol checker, master and slave side
// ============================================================================

module nk_axi4_chk #(
    parameter int ID_W   = 6,
    parameter int ADDR_W = 40,
    parameter int DATA_W = 256
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [    ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                awvalid,
    input logic                awready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    input logic [    ID_W-1:0] arid,
    input logic [  ADDR_W-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                arvalid,
    input logic                arready,
    input logic [    ID_W-1:0] rid,
    input logic [  DATA_W-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);

  localparam int MAX_SIZE = $clog2(DATA_W / 8);

  // ---------------------------------------------------------------- handshakes
  aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ));
  w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));
  ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ));
  b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ));
  r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ));

  // ---------------------------------------------------------------- bursts
  aw_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> awburst == 2'b01 && awsize <= MAX_SIZE &&
                ({1'b0, awaddr[11:0]} + ((13'(awlen) + 13'd1) << awsize)) <= 13'h1000);
  ar_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid |-> arburst == 2'b01 && arsize <= MAX_SIZE &&
                ({1'b0, araddr[11:0]} + ((13'(arlen) + 13'd1) << arsize)) <= 13'h1000);

  // ---------------------------------------------------------------- reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_quiet : assert (!awvalid && !wvalid && !arvalid);
    end
  end

  // ---------------------------------------------------------------- write data against addresses
  // W may run ahead of AW, so burst lengths are matched in order.
  int aw_lens [$];
  int w_lens  [$];
  int w_count;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_lens.delete();
      w_lens.delete();
      w_count = 0;
    end else begin
      if (awvalid && awready) aw_lens.push_back(int'(awlen) + 1);
      if (wvalid && wready) begin
        w_count++;
        if (wlast) begin
          w_lens.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_lens.size() != 0 && w_lens.size() != 0) begin
        wlast_place :
        assert (aw_lens[0] == w_lens[0])
        else $error("WLAST after %0d beats of a %0d-beat burst", w_lens[0], aw_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
      if (aw_lens.size() != 0) begin
        wlast_late :
        assert (w_count < aw_lens[0])
        else $error("write burst runs past AWLEN");
      end
    end
  end

endmodule
