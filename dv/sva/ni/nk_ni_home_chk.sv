// ============================================================================
// nk_ni_home_chk.sv : ejection and request queue checks of the NI home
// ============================================================================

module nk_ni_home_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       flit_valid_i,
    input logic       flit_level_i,
    input logic [2:0] eject_count_0_i,
    input logic [2:0] eject_count_1_i,
    input logic [1:0] eject_pop_i,
    input logic [7:0] queue_count_i,
    input logic [3:0] open_i,
    input logic       sort_go_i,
    input logic       sort_head_i,
    input logic [1:0] sort_part_i
);

  localparam int EJECT_DEPTH = 4;
  localparam int REQ_DEPTH = 2;

  logic [1:0][2:0] eject_count;

  assign eject_count = {eject_count_1_i, eject_count_0_i};

  // ---------------------------------------------------------------- ejection buffers
  for (genvar l = 0; l < 2; l++) begin : g_level
    a_eject_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flit_valid_i && flit_level_i == l |-> eject_count[l] < EJECT_DEPTH);

    a_eject_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) eject_pop_i[l] |-> eject_count[l] != 0);
  end

  // ---------------------------------------------------------------- partition queues
  for (genvar p = 0; p < 4; p++) begin : g_part
    a_request_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_i[2*p+:2] <= REQ_DEPTH);
  end

  // Body flits only ever extend an open request.
  a_body_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sort_go_i && !sort_head_i |-> open_i[sort_part_i]);

endmodule
