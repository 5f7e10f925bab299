// ============================================================================
// nk_xlane_spare_chk.sv : lane map switch and spare takeover checks
// ============================================================================

module nk_xlane_spare_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        map_req_i,
    input logic        map_ack_o,
    input logic        fence_req_o,
    input logic        fence_ack_i,
    input logic        copy_valid_o,
    input logic        copy_ready_i,
    input logic        copy_done_i,
    input logic [ 4:0] lane_idle_i,
    input logic [11:0] lane_map_o
);

  // Set from the drained answer of nk_vseq until the fence is released. A
  // testbench may run a few cycles before its first reset with random
  // register values, so the checks start with that reset.
  logic armed_q = 1'b0;
  logic drained_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q   <= 1'b1;
      drained_q <= 1'b0;
    end else if (!fence_req_o) begin
      drained_q <= 1'b0;
    end else if (fence_ack_i) begin
      drained_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- copy
  a_copy_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) copy_valid_o |-> drained_q)
  else $error("slice copy offered before nk_vseq answered drained");

  a_copy_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) copy_valid_o |-> (&lane_idle_i))
  else $error("slice copy offered while a lane is busy");

  a_copy_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) copy_valid_o |-> copy_ready_i)
  else $error("slice copy offered while the copy engine is busy");

  // ---------------------------------------------------------------- map switch
  a_map_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) (lane_map_o != $past(
      lane_map_o
  )) |-> ($past(
      drained_q
  ) && (&$past(
      lane_idle_i
  ))))
  else $error("lane map changed outside a drained fence or while a lane was busy");

  // ---------------------------------------------------------------- handshakes
  a_release_with_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) (!fence_req_o && $past(
      fence_req_o
  )) |-> (map_ack_o && !$past(
      map_ack_o
  )))
  else $error("fence released without the acknowledge of its map request");

  a_ack_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) (map_ack_o && !$past(
      map_ack_o
  )) |-> $past(
      drained_q
  ))
  else $error("map request acknowledged before nk_vseq answered drained");

  a_ack_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) (map_ack_o && map_req_i) |=> map_ack_o)
  else $error("map acknowledge dropped while the request is high");

  a_fence_only_on_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) (fence_req_o && !$past(
      fence_req_o
  )) |-> $past(
      map_req_i, 2
  ))
  else $error("fence raised without a map request");

  c_copy_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni || !armed_q) drained_q && copy_done_i);

endmodule
