// ============================================================================
// nk_xlane_chk.sv : handshake checks at the ports of the lane array
// ============================================================================

module nk_xlane_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic         alu_valid_i,
    input logic         alu_ready_o,
    input logic [129:0] alu_uop_i,
    input logic         mac_valid_i,
    input logic         mac_ready_o,
    input logic [129:0] mac_uop_i,
    input logic         xl_valid_i,
    input logic         xl_ready_o,
    input logic [136:0] xl_uop_i,
    input logic         ls_rd_valid_i,
    input logic         ls_rd_ready_o,
    input logic [  5:0] ls_rd_addr_i,
    input logic         ls_rd_data_valid_o,
    input logic         ls_rd_data_ready_i,
    input logic [255:0] ls_rd_data_o,
    input logic         ls_wr_valid_i,
    input logic         ls_wr_ready_o,
    input logic [  5:0] ls_wr_addr_i,
    input logic [255:0] ls_wr_data_i,
    input logic [ 31:0] ls_wr_be_i,
    input logic [  4:0] lane_xw_valid_o,
    input logic [  4:0] lane_xw_ready_i,
    input logic [ 34:0] lane_xw_addr_o,
    input logic [319:0] lane_xw_data_o
);

  // ---------------------------------------------------------------- issue ports
  a_alu_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alu_valid_i && !alu_ready_o) |=> (alu_valid_i && $stable(
      alu_uop_i
  )))
  else $error("ALU micro-operation withdrawn or changed before ready");

  a_mac_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mac_valid_i && !mac_ready_o) |=> (mac_valid_i && $stable(
      mac_uop_i
  )))
  else $error("MAC micro-operation withdrawn or changed before ready");

  a_xl_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (xl_valid_i && !xl_ready_o) |=> (xl_valid_i && $stable(
      xl_uop_i
  )))
  else $error("cross-lane micro-operation withdrawn or changed before ready");

  // ---------------------------------------------------------------- issued MAC operations
  // The MAC keeps no high half of a 64-bit product, so vmulh, vmulhu,
  // vmulhsu and vsmul (codes 1, 2, 3 and 15) must never arrive at SEW 64.
  a_mac_sew64_low :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mac_valid_i && (mac_uop_i[72:71] == 2'd3)) |->
      !(mac_uop_i[70:64] inside {7'd1, 7'd2, 7'd3, 7'd15}))
  else $error("MAC micro-operation at SEW 64 reads the high half of the product");

  // ---------------------------------------------------------------- VRF port of nk_vlsu
  a_ls_rd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ls_rd_valid_i && !ls_rd_ready_o) |=> (ls_rd_valid_i && $stable(
      ls_rd_addr_i
  )))
  else $error("VRF read withdrawn or changed before ready");

  a_ls_rd_data_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ls_rd_data_valid_o && !ls_rd_data_ready_i) |=>
      (ls_rd_data_valid_o && $stable(
      ls_rd_data_o
  )))
  else $error("VRF read data withdrawn or changed before taken");

  a_ls_wr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ls_wr_valid_i && !ls_wr_ready_o) |=>
      (ls_wr_valid_i && $stable(
      ls_wr_addr_i
  ) && $stable(
      ls_wr_data_i
  ) && $stable(
      ls_wr_be_i
  )))
  else $error("VRF write withdrawn or changed before ready");

  // ---------------------------------------------------------------- cross-lane writes to the slices
  for (genvar s = 0; s < 5; s++) begin : g_slot
    a_xw_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (lane_xw_valid_o[s] && !lane_xw_ready_i[s]) |=>
        (lane_xw_valid_o[s] && $stable(
        lane_xw_addr_o[s*7+:7]
    ) && $stable(
        lane_xw_data_o[s*64+:64]
    )))
    else $error("cross-lane write withdrawn or changed before ready");
  end

  // ---------------------------------------------------------------- reset
  // The readies are flip-flops. A simulation that starts with rst_ni low
  // gives their asynchronous reset no edge, so they are reset only by the
  // first clock edge, and the check starts after it.
  logic clocked_q = 1'b0;

  always_ff @(posedge clk_i) clocked_q <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk_i)
      (clocked_q && !rst_ni)
      |-> !(alu_ready_o || mac_ready_o || xl_ready_o || ls_rd_ready_o || ls_wr_ready_o))
  else $error("a port is ready in reset");

endmodule

// Port register of the lane array: the ready is a flip-flop, a transfer
// that the lanes do not take at once waits in the register, and none is
// lost, repeated or passed. With PASS at 0 every transfer goes out from the
// output register, with a second register behind it.
module nk_xlane_skid_chk #(
    parameter int WIDTH = 8,
    parameter int PASS  = 1
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             open_i,
    input logic             in_valid_i,
    input logic             in_ready_o,
    input logic [WIDTH-1:0] in_data_i,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic [WIDTH-1:0] out_data_o,
    input logic             full_o
);

  // Transfers taken at the port and not yet sent to the lanes
  logic [1:0] waiting_q;
  logic [WIDTH-1:0] order_q[2];
  logic in_fire;
  logic out_fire;

  assign in_fire = in_valid_i && in_ready_o;

  // The ready flip-flop is reset by the first clock edge when the
  // simulation starts with rst_ni already low (no edge on it).
  logic clocked_q = 1'b0;

  always_ff @(posedge clk_i) clocked_q <= 1'b1;
  assign out_fire = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) waiting_q <= 2'd0;
    else waiting_q <= waiting_q + 2'(in_fire) - 2'(out_fire);
  end

  // Reference copy of the waiting transfers, oldest first
  always_ff @(posedge clk_i) begin
    if (out_fire) begin
      order_q[0] <= order_q[1];
    end
    if (in_fire && (waiting_q >= 2'(out_fire))) begin
      order_q[1'(waiting_q - 2'(out_fire))] <= in_data_i;
    end
  end

  a_ready_after_reset :
  assert property (@(posedge clk_i) (clocked_q && !$past(rst_ni)) |-> !in_ready_o)
  else $error("port ready in reset or in the first cycle after it");

  a_held_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(
      out_data_o
  )))
  else $error("waiting transfer withdrawn or changed before the lanes took it");

  c_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full_o && out_ready_i);

  if (PASS != 0) begin : g_pass
    a_ready_from_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) |-> (in_ready_o == (!full_o && $past(
        open_i
    ))))
    else $error("port ready not set exactly while the register is free and the port open");

    a_waiting_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (waiting_q == 2'(full_o)) && !(waiting_q != 2'd0 && in_fire && !out_fire))
    else $error("port register lost or repeated a transfer");

    a_pass_through :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !full_o |-> ((out_valid_o == in_fire) && (!in_fire || (out_data_o == in_data_i))))
    else $error("empty port register did not pass the transfer through");
  end else begin : g_registered
    a_ready_from_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
        rst_ni
    ) |-> (in_ready_o == ((waiting_q != 2'd2) && $past(
        open_i
    ))))
    else $error("port ready not set exactly while the second register is free and the port open");

    a_waiting_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (full_o == (waiting_q != 2'd0)) && (out_valid_o == (waiting_q != 2'd0))
        && (waiting_q != 2'd3))
    else $error("port registers lost or repeated a transfer");

    a_oldest_out :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_valid_o |-> (out_data_o == order_q[0]))
    else $error("port registers sent a transfer out of order or changed it");

    c_both_full :
    cover property (@(posedge clk_i) disable iff (!rst_ni) waiting_q == 2'd2);
  end

endmodule
