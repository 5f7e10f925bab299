// ============================================================================
// nk_ni_hrsp_chk.sv : response queue, row and arbiter checks of the NI home
// ============================================================================

module nk_ni_hrsp_chk (
    input logic                clk_i,
    input logic                rst_ni,
    input logic        [ 11:0] count_i,
    input logic        [  3:0] pop_i,
    input logic        [  3:0] reserve_i,
    input logic        [  3:0] data_ok_i,
    input logic        [ 31:0] row_free_i,
    input logic        [  4:0] alloc_row_i,
    input logic                finish_i,
    input logic        [  4:0] send_row_i,
    input logic signed [ 39:0] deficit_i,
    input logic                inj_valid_i,
    input logic                inj_grant_i,
    input logic        [142:0] inj_flit_i
);

  localparam int RSP_DEPTH = 4;

  // ---------------------------------------------------------------- response queues
  for (genvar p = 0; p < 4; p++) begin : g_part
    a_response_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_i[3*p+:3] <= RSP_DEPTH);

    a_response_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i[p] |-> count_i[3*p+:3] != 0);

    a_reserve_space :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     reserve_i[p] |-> count_i[3*p+:3] < RSP_DEPTH);

    a_deficit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $signed(
        deficit_i[10*p+:10]
    ) >= -4 && $signed(
        deficit_i[10*p+:10]
    ) <= 255);
  end

  // ---------------------------------------------------------------- response rows
  // A row is taken only while it is free, and at most 17 responses hold rows.
  a_row_taken_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_ok_i != '0 |-> row_free_i[alloc_row_i]);

  a_row_spare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(row_free_i) >= 15);

  a_row_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_i |-> !row_free_i[send_row_i]);

  // ---------------------------------------------------------------- response injection
  a_inject_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   inj_valid_i && !inj_grant_i |=> inj_valid_i && $stable(
      inj_flit_i
  ));

endmodule
