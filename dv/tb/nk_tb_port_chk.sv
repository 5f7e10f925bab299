// ============================================================================
// nk_tb_port_chk.sv : handshake and reset rules at the cluster ports
// ============================================================================
module nk_tb_port_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         awvalid_i,
    input logic         awready_i,
    input logic [ 58:0] aw_payload_i,
    input logic         wvalid_i,
    input logic         wready_i,
    input logic [288:0] w_payload_i,
    input logic         arvalid_i,
    input logic         arready_i,
    input logic [ 58:0] ar_payload_i,
    input logic         bvalid_i,
    input logic         bready_i,
    input logic         rvalid_i,
    input logic         rready_i,
    input logic [ 33:0] r_payload_i,
    input logic         step_req_i,
    input logic         step_ack_i,
    input logic [  3:0] step_i,
    input logic [  2:0] axil_ready_i,
    input logic [  5:0] out_valid_i
);

  // ---------------------------------------------------------------- cycles since the release
  // The ports are unknown at power-up until rst_ni is first asserted.
  int unsigned since_release = 0;
  bit          reset_seen = 1'b0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_release <= 0;
      reset_seen    <= 1'b1;
    end else if (since_release < 8) begin
      since_release <= since_release + 1;
    end
  end

  // ---------------------------------------------------------------- reset
  a_reset_quiet :
  assert property (@(posedge clk_i)
                   (reset_seen || !rst_ni) && since_release < 2 |->
                   axil_ready_i == 3'b0 && out_valid_i == 6'b0)
  else $error("nk_tb_port_chk: port active within reset");

  // ---------------------------------------------------------------- valid held with a stable payload
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   awvalid_i && !awready_i |=> awvalid_i && $stable(
      aw_payload_i
  ))
  else $error("nk_tb_port_chk: AW dropped or changed before ready");

  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wvalid_i && !wready_i |=> wvalid_i && $stable(
      w_payload_i
  ))
  else $error("nk_tb_port_chk: W dropped or changed before ready");

  a_ar_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   arvalid_i && !arready_i |=> arvalid_i && $stable(
      ar_payload_i
  ))
  else $error("nk_tb_port_chk: AR dropped or changed before ready");

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i && !bready_i |=> bvalid_i)
  else $error("nk_tb_port_chk: AXI4-Lite B dropped before ready");

  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rvalid_i && !rready_i |=> rvalid_i && $stable(
      r_payload_i
  ))
  else $error("nk_tb_port_chk: AXI4-Lite R dropped or changed before ready");

  // ---------------------------------------------------------------- clock step handshake
  a_step_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_req_i && !step_ack_i |=> step_req_i && $stable(
      step_i
  ))
  else $error("nk_tb_port_chk: clock step request dropped or changed before acknowledge");

  a_step_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_req_i && step_ack_i |=> !step_req_i)
  else $error("nk_tb_port_chk: clock step request raised before the acknowledge dropped");

endmodule
