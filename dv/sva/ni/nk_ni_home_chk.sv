// ============================================================================
// nk_ni_home_chk.sv : queue and arbiter checks of the NI home side
// ============================================================================

module nk_ni_home_chk (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                flit_valid_i,
    input logic                flit_level_i,
    input logic        [  2:0] ej_count_0_i,
    input logic        [  2:0] ej_count_1_i,
    input logic        [  1:0] ej_pop_i,
    input logic        [  7:0] rq_count_i,
    input logic        [ 11:0] rs_count_i,
    input logic        [  3:0] rs_pop_i,
    input logic        [  3:0] open_i,
    input logic                sort_go_i,
    input logic                sort_head_i,
    input logic        [  1:0] sort_part_i,
    input logic signed [ 39:0] deficit_i,
    input logic                inj_valid_i,
    input logic                inj_grant_i,
    input logic        [142:0] inj_flit_i
);

  localparam int EJECT_DEPTH = 4;
  localparam int REQ_DEPTH = 2;
  localparam int RSP_DEPTH = 4;

  logic [1:0][2:0] ej_count;

  assign ej_count = {ej_count_1_i, ej_count_0_i};

  // ---------------------------------------------------------------- ejection buffers
  for (genvar l = 0; l < 2; l++) begin : g_level
    a_eject_overflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     flit_valid_i && flit_level_i == l |-> ej_count[l] < EJECT_DEPTH);

    a_eject_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ej_pop_i[l] |-> ej_count[l] != 0);
  end

  // ---------------------------------------------------------------- partition queues
  for (genvar p = 0; p < 4; p++) begin : g_part
    a_request_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rq_count_i[2*p+:2] <= REQ_DEPTH);

    a_response_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rs_count_i[3*p+:3] <= RSP_DEPTH);

    a_response_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rs_pop_i[p] |-> rs_count_i[3*p+:3] != 0);

    a_deficit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
        deficit_i[10*p+:10]
    ) >= -4 && $signed(
        deficit_i[10*p+:10]
    ) <= 255);
  end

  // Body flits only ever extend an open request.
  a_body_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sort_go_i && !sort_head_i |-> open_i[sort_part_i]);

  // ---------------------------------------------------------------- response injection
  a_inject_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   inj_valid_i && !inj_grant_i |=> inj_valid_i && $stable(
      inj_flit_i
  ));

endmodule
