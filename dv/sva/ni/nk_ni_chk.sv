// ============================================================================
// nk_ni_chk.sv : handshake, credit and queue checks of nk_ni
// ============================================================================

module nk_ni_chk (
    input logic          clk_i,
    input logic          rst_ni,
    input logic [2249:0] cfg_i,
    input logic [   3:0] tile_id_i,
    input logic          tpreq_valid_i,
    input logic          tpreq_ready_o,
    input logic [  47:0] tpreq_fields_i,
    input logic          tprsp_valid_o,
    input logic          tprsp_ready_i,
    input logic [ 137:0] tprsp_fields_o,
    input logic          lnk_out_valid_o,
    input logic [ 142:0] lnk_out_flit_o,
    input logic          lnk_out_credit_valid_i,
    input logic [   1:0] lnk_out_credit_vc_i,
    input logic          lnk_in_valid_i,
    input logic [ 142:0] lnk_in_flit_i,
    input logic          lnk_in_credit_valid_o,
    input logic [   1:0] lnk_in_credit_vc_o,
    input logic [   3:0] hreq_valid_o,
    input logic [   3:0] hreq_ready_i,
    input logic [  15:0] hreq_op_o,
    input logic [  11:0] hreq_size_o,
    input logic [ 159:0] hreq_addr_o,
    input logic [ 255:0] hreq_mask_o,
    input logic [   3:0] hrsp_space_o,
    input logic [   3:0] hrsp_valid_i,
    input logic [   7:0] hrsp_status_i,
    input logic          err_valid_o,
    input logic          err_ready_i,
    input logic [  52:0] err_fields_o,
    input logic [   2:0] credit_0_i,
    input logic [   2:0] credit_1_i,
    input logic [   2:0] credit_2_i,
    input logic [   2:0] credit_3_i,
    input logic [   2:0] owed_0_i,
    input logic [   2:0] owed_1_i,
    input logic [   2:0] owed_2_i,
    input logic [   2:0] owed_3_i,
    input logic [   1:0] issue_count_i,
    input logic [   4:0] done_count_i,
    input logic [   1:0] out_count_i,
    input logic [  15:0] tracker_valid_i,
    input logic          idle_o
);

  localparam int DEPTH = 4;

  logic [3:0][2:0] credit;
  logic [3:0][2:0] owed;

  assign credit = {credit_3_i, credit_2_i, credit_1_i, credit_0_i};
  assign owed   = {owed_3_i, owed_2_i, owed_1_i, owed_0_i};

  // ---------------------------------------------------------------- tile port
  a_tpreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tpreq_valid_i && !tpreq_ready_o |=> tpreq_valid_i && $stable(
      tpreq_fields_i
  ));

  a_tpreq_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !tpreq_ready_o);

  a_tprsp_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tprsp_valid_o && !tprsp_ready_i |=> tprsp_valid_o && $stable(
      tprsp_fields_o
  ));

  // ---------------------------------------------------------------- home port
  for (genvar p = 0; p < 4; p++) begin : g_home
    a_hreq_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hreq_valid_o[p] && !hreq_ready_i[p] |=> hreq_valid_o[p] &&
                     $stable(
        hreq_op_o[4*p+:4]
    ) && $stable(
        hreq_addr_o[40*p+:40]
    ) && $stable(
        hreq_mask_o[64*p+:64]
    ));

    a_grant_space :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hreq_ready_i[p] |-> hreq_valid_o[p] && hrsp_space_o[p]);

    a_hrsp_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     hreq_valid_o[p] && hreq_ready_i[p] |-> ##2 hrsp_valid_i[p]);

    a_hrsp_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hrsp_valid_i[p] |-> $past(
        hreq_valid_o[p] && hreq_ready_i[p], 2
    ));
  end

  // ---------------------------------------------------------------- bank lanes
  // Responses with status OK that arrive together never share a word lane,
  // because each bank serves one access per cycle. The NI stores them in one
  // row of its response RAM and relies on this.
  function automatic logic [7:0] words_of(input logic [2:0] size, input logic [39:0] addr);
    case (size)
      3'd6:    return 8'hff;
      3'd5:    return 8'h0f << (4 * addr[5]);
      3'd4:    return 8'h03 << (2 * addr[5:4]);
      default: return 8'h01 << addr[5:3];
    endcase
  endfunction

  logic [3:0][7:0] lanes_q[2];

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 4; p++)
    lanes_q[0][p] <= words_of(hreq_size_o[3*p+:3], hreq_addr_o[40*p+:40]);
    lanes_q[1] <= lanes_q[0];
  end

  for (genvar p = 0; p < 4; p++) begin : g_lane
    for (genvar q = p + 1; q < 4; q++) begin : g_other
      a_lane_exclusive :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       hrsp_valid_i[p] && hrsp_valid_i[q] && hrsp_status_i[2*p+:2] == 2'd0 &&
                       hrsp_status_i[2*q+:2] == 2'd0 |-> (lanes_q[1][p] & lanes_q[1][q]) == '0);
    end
  end

  // ---------------------------------------------------------------- error port
  a_err_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   err_valid_o && !err_ready_i |=> err_valid_o && $stable(
      err_fields_o
  ));

  // ---------------------------------------------------------------- link credits
  for (genvar v = 0; v < 4; v++) begin : g_vc
    a_credit_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit[v] <= DEPTH);

    a_owed_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) owed[v] <= DEPTH);

    a_send_with_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lnk_out_valid_o && {lnk_out_flit_o[130], lnk_out_flit_o[131]} == 2'(v) |->
                     $past(
        credit[v]
    ) != 0);
  end

  // ---------------------------------------------------------------- wormhole order
  // Between a head and its tail a VC carries only that packet, on both links.
  logic [3:0] out_open_q;
  logic [3:0] in_open_q;

  wire  [1:0] out_vc = {lnk_out_flit_o[130], lnk_out_flit_o[131]};
  wire  [1:0] in_vc = {lnk_in_flit_i[130], lnk_in_flit_i[131]};
  wire        out_head = lnk_out_flit_o[129:128] == 2'd0 || lnk_out_flit_o[129:128] == 2'd3;
  wire        out_tail = lnk_out_flit_o[129:128] == 2'd2 || lnk_out_flit_o[129:128] == 2'd3;
  wire        in_head = lnk_in_flit_i[129:128] == 2'd0 || lnk_in_flit_i[129:128] == 2'd3;
  wire        in_tail = lnk_in_flit_i[129:128] == 2'd2 || lnk_in_flit_i[129:128] == 2'd3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_open_q <= '0;
      in_open_q  <= '0;
    end else begin
      if (lnk_out_valid_o) out_open_q[out_vc] <= !out_tail;
      if (lnk_in_valid_i) in_open_q[in_vc] <= !in_tail;
    end
  end

  a_out_wormhole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lnk_out_valid_o |-> out_head == !out_open_q[out_vc]);

  a_in_wormhole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lnk_in_valid_i |-> in_head == !in_open_q[in_vc]);

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !lnk_out_valid_o && !lnk_in_credit_valid_o &&
                   !err_valid_o && hreq_valid_o == '0 && !tprsp_valid_o);

  // ---------------------------------------------------------------- partition fields
  // Request packets carry the tile's partition from the active table and
  // travel on its VC level; responses come back on the same level.
  logic [2249:0] cfg_q;
  logic [   1:0] tile_part;
  logic [   1:0] in_part;

  always_ff @(posedge clk_i) cfg_q <= cfg_i;

  assign tile_part = cfg_q[2216+2*tile_id_i+:2];
  assign in_part   = lnk_in_flit_i[8:7];

  a_req_partition :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lnk_out_valid_o && !lnk_out_flit_o[130] && out_head |->
                   lnk_out_flit_o[8:7] == tile_part);

  a_req_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lnk_out_valid_o && !lnk_out_flit_o[130] && out_head |->
                   lnk_out_flit_o[131] == cfg_q[554*tile_part+553]);

  a_home_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lnk_in_valid_i && !lnk_in_flit_i[130] && in_head |->
                   lnk_in_flit_i[131] == cfg_q[554*in_part+553]);

  a_rsp_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lnk_in_valid_i && lnk_in_flit_i[130] && in_head |->
                   lnk_in_flit_i[131] == cfg_q[554*tile_part+553]);

  // ---------------------------------------------------------------- queues
  a_issue_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_count_i <= 2);

  a_done_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_count_i <= 16);

  a_out_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_count_i <= 2);

  a_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o == (tracker_valid_i == '0));

  a_idle_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   idle_o |-> issue_count_i == 0 && done_count_i == 0);

  // ---------------------------------------------------------------- response intake
  // A response flit always belongs to a tracker entry in use.
  a_rsp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lnk_in_valid_i && lnk_in_flit_i[130] &&
                   (lnk_in_flit_i[129:128] == 2'd0 || lnk_in_flit_i[129:128] == 2'd3) |=>
                   tracker_valid_i[$past(
      lnk_in_flit_i[12:9]
  )]);

endmodule
