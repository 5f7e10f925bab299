// ============================================================================
// nk_axi_port_chk.sv : link and handshake checks of a mesh port
// ============================================================================

module nk_axi_port_chk #(
    parameter int FLIT_W = 143,
    parameter int DEPTH  = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              out_flit_valid,
    input logic [FLIT_W-1:0] out_flit,
    input logic              out_credit_valid,
    input logic [       1:0] out_credit_vc,
    input logic              rd_req,
    input logic              rd_gnt,
    input logic              rep_valid,
    input logic              rep_ready,
    input logic [       5:0] rep_id
);

  localparam int VNET = 130;
  localparam int VC = 131;

  // ---------------------------------------------------------------- outbound link
  int credits[4];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      credits = '{DEPTH, DEPTH, DEPTH, DEPTH};
    end else begin
      // Credit counters of the outbound link, kept here independently
      if (out_flit_valid) begin
        credits[{out_flit[VNET], out_flit[VC]}]--;
        credit_spent :
        assert (credits[{out_flit[VNET], out_flit[VC]}] >= 0)
        else $error("flit sent without a credit");
      end
      if (out_credit_valid) begin
        credits[out_credit_vc]++;
        credit_bound :
        assert (credits[out_credit_vc] <= DEPTH)
        else $error("credit counter past %0d", DEPTH);
      end
    end
  end

  // ---------------------------------------------------------------- handshakes
  gnt_needs_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_gnt |-> rd_req);
  rep_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rep_valid && !rep_ready |=> rep_valid && $stable(
      rep_id
  ));

endmodule
