// ============================================================================
// nk_lane_bank_chk.sv : checks on VRF bank ports and lane handshakes
// ============================================================================

// Every bank serves at most one read and one write per cycle, and only
// ports that asked for it.
module nk_lane_vrf_chk #(
    parameter int READERS = 4,
    parameter int WRITERS = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [  READERS-1:0] rreq_i,
    input logic [READERS*7-1:0] raddr_i,
    input logic [  READERS-1:0] rgnt_o,
    input logic [  WRITERS-1:0] wreq_i,
    input logic [WRITERS*7-1:0] waddr_i,
    input logic [  WRITERS-1:0] wgnt_o
);

  function automatic bit one_per_bank(logic [31:0] gnt, logic [191:0] addr, int ports);
    bit [7:0] used = '0;
    for (int p = 0; p < ports; p++) begin
      if (gnt[p]) begin
        if (used[addr[p*7+:3]]) return 1'b0;
        used[addr[p*7+:3]] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  a_bank_one_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_per_bank(
      32'(rgnt_o), 192'(raddr_i), READERS
  ))
  else $error("two reads granted on one bank");

  a_bank_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) one_per_bank(
      32'(wgnt_o), 192'(waddr_i), WRITERS
  ))
  else $error("two writes granted on one bank");

  a_bank_read_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rgnt_o & ~rreq_i) == '0)
  else $error("read grant without a request");

  a_bank_write_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wgnt_o & ~wreq_i) == '0)
  else $error("write grant without a request");

  // Round robin: a request waits for at most one grant to each other port.
  // A queue holds its request and address until it is granted.
  for (genvar p = 0; p < READERS; p++) begin : g_fair
    int wait_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) wait_q <= 0;
      else wait_q <= (rreq_i[p] && !rgnt_o[p]) ? wait_q + 1 : 0;
    end
    a_read_served :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < READERS)
    else $error("read request starved");
  end

endmodule

// Partial result of a reduction: held until nk_xlane takes it.
module nk_lane_red_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        red_valid_o,
    input logic        red_ready_i,
    input logic [63:0] red_data_o
);

  a_red_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (red_valid_o && !red_ready_i) |=> (red_valid_o && $stable(
      red_data_o
  )))
  else $error("reduction partial dropped or changed before it was taken");

endmodule
