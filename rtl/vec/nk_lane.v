// ============================================================================
// nk_lane.v : one vector lane slice
// ============================================================================

module nk_lane (
    clk_i,
    clk_test_i,
    rst_ni,
    tile_id_i,
    slot_i,
    lane_idx_i,
    alu_valid_i,
    alu_ready_o,
    alu_uop_i,
    alu_range_i,
    mac_valid_i,
    mac_ready_o,
    mac_uop_i,
    mac_range_i,
    work_pending_i,
    alu_done_o,
    alu_done_sat_o,
    mac_done_o,
    mac_done_sat_o,
    red_valid_o,
    red_data_o,
    red_ready_i,
    lsr_valid_i,
    lsr_ready_o,
    lsr_addr_i,
    lsr_data_valid_o,
    lsr_data_o,
    lsr_data_ready_i,
    lsw_valid_i,
    lsw_ready_o,
    lsw_addr_i,
    lsw_data_i,
    lsw_be_i,
    lsw_done_o,
    xr_valid_i,
    xr_ready_o,
    xr_addr_i,
    xr_data_valid_o,
    xr_data_o,
    xr_data_ready_i,
    xw_valid_i,
    xw_ready_o,
    xw_addr_i,
    xw_data_i,
    xw_done_o,
    v0_o,
    idle_o,
    tst_valid_i,
    tst_cmd_i,
    tst_word_i,
    tst_data_i,
    tst_idle_i,
    tst_done_o,
    tst_result_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lhm.vh"

  localparam XR_PORTS = 3;
  localparam READERS = 12;
  localparam WRITERS = 5;

  localparam RD_ALU_A = 0;
  localparam RD_ALU_B = 1;
  localparam RD_ALU_C = 2;
  localparam RD_MAC_A = 3;
  localparam RD_MAC_B = 4;
  localparam RD_MAC_C = 5;
  localparam RD_MAC_D = 6;
  localparam RD_LSR = 7;
  localparam RD_LSM = 8;
  localparam RD_XR0 = 9;

  localparam WR_ALU = 0;
  localparam WR_MAC0 = 1;
  localparam WR_MAC1 = 2;
  localparam WR_LSW = 3;
  localparam WR_XW = 4;

  localparam AW = NK_VRF_ADDR_W;
  localparam VA = NK_LN_ADDR_W;
  localparam AWQ_CNT_W = $clog2(NK_LN_AWQ_DEPTH) + 1;
  localparam MWQ_CNT_W = $clog2(NK_LN_MWQ_DEPTH) + 1;
  localparam XW_CNT_W = $clog2(NK_LN_XQ_DEPTH) + 1;

  input wire clk_i;
  input wire clk_test_i;
  input wire rst_ni;
  input wire [NK_LHM_TILE_W-1:0] tile_id_i;
  input wire [NK_LHM_SLOT_W-1:0] slot_i;
  input wire [1:0] lane_idx_i;
  input wire alu_valid_i;
  output wire alu_ready_o;
  input wire [NK_LN_UOP_W-1:0] alu_uop_i;
  input wire [NK_LN_RANGE_W-1:0] alu_range_i;
  input wire mac_valid_i;
  output wire mac_ready_o;
  input wire [NK_LN_UOP_W-1:0] mac_uop_i;
  input wire [NK_LN_RANGE_W-1:0] mac_range_i;
  input wire work_pending_i;
  output wire alu_done_o;
  output wire alu_done_sat_o;
  output wire mac_done_o;
  output wire mac_done_sat_o;
  output wire red_valid_o;
  output wire [NK_LANE_W-1:0] red_data_o;
  input wire red_ready_i;
  input wire lsr_valid_i;
  output wire lsr_ready_o;
  input wire [AW-1:0] lsr_addr_i;
  output wire lsr_data_valid_o;
  output wire [NK_LANE_W-1:0] lsr_data_o;
  input wire lsr_data_ready_i;
  input wire lsw_valid_i;
  output wire lsw_ready_o;
  input wire [AW-1:0] lsw_addr_i;
  input wire [NK_LANE_W-1:0] lsw_data_i;
  input wire [7:0] lsw_be_i;
  output wire lsw_done_o;
  input wire [XR_PORTS-1:0] xr_valid_i;
  output wire [XR_PORTS-1:0] xr_ready_o;
  input wire [XR_PORTS*AW-1:0] xr_addr_i;
  output wire [XR_PORTS-1:0] xr_data_valid_o;
  output wire [XR_PORTS*NK_LANE_W-1:0] xr_data_o;
  input wire [XR_PORTS-1:0] xr_data_ready_i;
  input wire xw_valid_i;
  output wire xw_ready_o;
  input wire [VA-1:0] xw_addr_i;
  input wire [NK_LANE_W-1:0] xw_data_i;
  output wire xw_done_o;
  output wire [NK_LN_MASK_BITS-1:0] v0_o;
  output wire idle_o;
  input wire tst_valid_i;
  input wire [NK_TST_CMD_W-1:0] tst_cmd_i;
  input wire [NK_TST_WCODE_W-1:0] tst_word_i;
  input wire [NK_LANE_W-1:0] tst_data_i;
  input wire [NK_LN_IDLE_W-1:0] tst_idle_i;
  output wire tst_done_o;
  output wire [NK_TST_RES_W-1:0] tst_result_o;

  // ==========================================================================
  // Clocks and VRF
  // ==========================================================================

  wire clk_unit;
  wire tst_sel;
  wire tst_on;

  nk_clk_sel u_clk_sel (
      .clk_i     (clk_i),
      .clk_test_i(clk_test_i),
      .rst_ni    (rst_ni),
      .sel_test_i(tst_sel),
      .on_test_o (tst_on),
      .clk_o     (clk_unit)
  );

  wire [               READERS-1:0] rreq;
  wire [            READERS*VA-1:0] raddr;
  wire [               READERS-1:0] rgnt;
  wire [NK_VRF_BANKS*NK_LANE_W-1:0] bank_rdata;
  wire [               WRITERS-1:0] wreq;
  wire [            WRITERS*VA-1:0] waddr;
  wire [     WRITERS*NK_LANE_W-1:0] wdata;
  wire [               WRITERS-1:0] wgnt;

  // The MAC writes first, so a chained multiply-accumulate never loses a
  // cycle to a load or cross-lane write in the same bank.
  localparam [WRITERS-1:0] WRITE_FIRST = (1 << WR_MAC0) | (1 << WR_MAC1);

  nk_lane_vrf #(
      .READERS    (READERS),
      .WRITERS    (WRITERS),
      .WRITE_FIRST(WRITE_FIRST)
  ) u_vrf (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rreq_i (rreq),
      .raddr_i(raddr),
      .rgnt_o (rgnt),
      .rdata_o(bank_rdata),
      .wreq_i (wreq),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wgnt_o (wgnt),
      .v0_o   (v0_o)
  );

  // ==========================================================================
  // Operand read queues
  // ==========================================================================

  wire [          READERS-1:0] rq_push;
  wire [       READERS*VA-1:0] rq_push_addr;
  wire [          READERS-1:0] rq_fill;
  wire [READERS*NK_LANE_W-1:0] rq_fill_data;
  wire [          READERS-1:0] rq_head_valid;
  wire [READERS*NK_LANE_W-1:0] rq_head_data;
  wire [          READERS-1:0] rq_pop;
  wire [          READERS-1:0] rq_full;
  wire [          READERS-1:0] rq_empty;

  // The ALU and MAC queues match the micro-operation queues. Store data and
  // the cross-lane streams move one word per request and need less room.
  function automatic integer queue_depth;
    input integer reader;
    begin
      queue_depth = (reader >= RD_LSR) ? NK_LN_XQ_DEPTH : NK_LN_UQ_DEPTH;
    end
  endfunction

  // Only the first operands and the accumulator words are ever pushed with data.
  function automatic integer queue_fill;
    input integer reader;
    begin
      queue_fill = ((reader == RD_ALU_A) || (reader == RD_MAC_A) || (reader == RD_MAC_C) ||
                    (reader == RD_MAC_D)) ? 1 : 0;
    end
  endfunction

  // ---------------------------------------------------------------- scratch redirects
  // A micro-operation that reads v0 as data while v0 holds the mask layout
  // takes words 0 and 1 from the scratch words, and one whose old
  // destination is held in the other layout takes it from the scratch word
  // of the same parity.
  function automatic [VA-1:0] scratch_v0;
    input [NK_LN_UOP_W-1:0] uop;
    input [AW-1:0] addr;
    begin
      scratch_v0 = {uop[NK_LN_U_SCR_V0] && (addr[AW-1:1] == {(AW - 1) {1'b0}}), addr};
    end
  endfunction

  function automatic [VA-1:0] scratch_old;
    input [NK_LN_UOP_W-1:0] uop;
    input [AW-1:0] addr;
    begin
      scratch_old = uop[NK_LN_U_SCR_OLD] ? {1'b1, {(AW - 1) {1'b0}}, addr[0]} : {1'b0, addr};
    end
  endfunction

  genvar port;
  generate
    for (port = 0; port < READERS; port = port + 1) begin : g_rdq
      if (port == RD_LSM) begin : g_lsm
        assign rq_head_valid[port] = 1'b0;
        assign rq_head_data[port*NK_LANE_W+:NK_LANE_W] = {NK_LANE_W{1'b0}};
        assign rq_full[port] = 1'b0;
        assign rq_empty[port] = 1'b1;
      end else begin : g_queue
        nk_lane_rdq #(
            .DEPTH(queue_depth(port)),
            .FILL (queue_fill(port))
        ) u_rdq (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .push_i      (rq_push[port]),
            .push_addr_i (rq_push_addr[port*VA+:VA]),
            .push_fill_i (rq_fill[port]),
            .push_data_i (rq_fill_data[port*NK_LANE_W+:NK_LANE_W]),
            .req_o       (rreq[port]),
            .req_addr_o  (raddr[port*VA+:VA]),
            .gnt_i       (rgnt[port]),
            .bank_rdata_i(bank_rdata),
            .head_valid_o(rq_head_valid[port]),
            .head_data_o (rq_head_data[port*NK_LANE_W+:NK_LANE_W]),
            .pop_i       (rq_pop[port]),
            .full_o      (rq_full[port]),
            .empty_o     (rq_empty[port])
        );
      end
    end
  endgenerate

  // ==========================================================================
  // ALU issue
  // ==========================================================================

  // Enables, operand needs and queue entries of both ports are formed once
  // at accept, from the element range that nk_xlane sent with each
  // micro-operation and this lane's copy of v0.
  wire [NK_LN_AQ_W-1:0] alu_entry;
  wire [           2:0] alu_need;
  wire [NK_LN_MQ_W-1:0] mac_entry;
  wire [           1:0] mac_need;
  wire [ NK_LANE_W-1:0] alu_scalar_word;
  wire [ NK_LANE_W-1:0] mac_scalar_word;

  nk_lane_issue u_issue (
      .alu_uop_i        (alu_uop_i),
      .alu_range_i      (alu_range_i),
      .mac_uop_i        (mac_uop_i),
      .mac_range_i      (mac_range_i),
      .v0_i             (v0_o),
      .alu_entry_o      (alu_entry),
      .alu_need_o       (alu_need),
      .alu_scalar_word_o(alu_scalar_word),
      .mac_entry_o      (mac_entry),
      .mac_need_o       (mac_need),
      .mac_scalar_word_o(mac_scalar_word)
  );

  wire                  alu_accept = alu_valid_i && alu_ready_o;
  wire                  alu_uq_full;
  wire                  alu_uq_empty;
  wire [NK_LN_AQ_W+2:0] alu_head;
  wire                  alu_fire;

  nk_lane_fifo #(
      .WIDTH(NK_LN_AQ_W + 3),
      .DEPTH(NK_LN_UQ_DEPTH)
  ) u_alu_uq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (alu_accept),
      .push_data_i({alu_need, alu_entry}),
      .pop_i      (alu_fire),
      .head_o     (alu_head),
      .full_o     (alu_uq_full),
      .empty_o    (alu_uq_empty)
  );

  wire tst_busy;

  assign alu_ready_o = !alu_uq_full && !tst_busy;

  // A scalar operand enters the first operand queue with its data.
  assign rq_push[RD_ALU_A] = alu_accept && alu_need[0];
  assign rq_push[RD_ALU_B] = alu_accept && alu_need[1];
  assign rq_push[RD_ALU_C] = alu_accept && alu_need[2];
  assign rq_push_addr[RD_ALU_A*VA+:VA] = scratch_v0(alu_uop_i, alu_uop_i[NK_LN_U_VS1+:AW]);
  assign rq_push_addr[RD_ALU_B*VA+:VA] = scratch_v0(alu_uop_i, alu_uop_i[NK_LN_U_VS2+:AW]);
  assign rq_push_addr[RD_ALU_C*VA+:VA] = scratch_old(alu_uop_i, alu_uop_i[NK_LN_U_VD+:AW]);

  // ---------------------------------------------------------------- ALU fire
  wire [NK_LN_AQ_W-1:0] alu_head_entry = alu_head[NK_LN_AQ_W-1:0];
  wire [2:0] alu_head_need = alu_head[NK_LN_AQ_W+:3];
  wire [NK_LN_OP_W-1:0] alu_head_op = alu_head_entry[NK_LN_A_OP+:NK_LN_OP_W];
  wire alu_head_red_last = (alu_head_op >= NK_ALU_REDSUM) && (alu_head_op <= NK_ALU_WREDSUM) &&
      alu_head_entry[NK_LN_A_LAST];
  wire alu_busy;
  wire [2:0] alu_inflight;
  wire alu_red_block;
  wire [AWQ_CNT_W-1:0] alu_wq_count;
  wire alu_operands = (!alu_head_need[0] || rq_head_valid[RD_ALU_A]) &&
      (!alu_head_need[1] || rq_head_valid[RD_ALU_B]) &&
      (!alu_head_need[2] || rq_head_valid[RD_ALU_C]);
  wire alu_credit = ({1'b0, alu_wq_count} + {{(AWQ_CNT_W - 2) {1'b0}}, alu_inflight}) <
      NK_LN_AWQ_DEPTH;

  assign alu_fire = !alu_uq_empty && alu_operands && alu_credit && !alu_busy &&
      !(alu_head_red_last && alu_red_block);
  assign rq_pop[RD_ALU_A] = alu_fire && alu_head_need[0];
  assign rq_pop[RD_ALU_B] = alu_fire && alu_head_need[1];
  assign rq_pop[RD_ALU_C] = alu_fire && alu_head_need[2];

  wire                  alu_wq_push;
  wire                  alu_wq_we;
  wire [        AW-1:0] alu_wq_addr;
  wire [ NK_LANE_W-1:0] alu_wq_data;
  wire                  alu_wq_sat;
  wire                  alu_idle;

  wire                  unit_alu_fire;
  wire [NK_LN_AQ_W-1:0] unit_alu_entry;
  wire [ NK_LANE_W-1:0] unit_alu_a;
  wire [ NK_LANE_W-1:0] unit_alu_b;
  wire [ NK_LANE_W-1:0] unit_alu_c;
  wire [           1:0] unit_lane_idx;

  nk_lane_alu u_alu (
      .clk_i      (clk_unit),
      .rst_ni     (rst_ni),
      .test_i     (tst_busy),
      .fire_i     (unit_alu_fire),
      .entry_i    (unit_alu_entry),
      .a_i        (unit_alu_a),
      .b_i        (unit_alu_b),
      .c_i        (unit_alu_c),
      .lane_idx_i (unit_lane_idx),
      .busy_o     (alu_busy),
      .inflight_o (alu_inflight),
      .red_block_o(alu_red_block),
      .wq_push_o  (alu_wq_push),
      .wq_we_o    (alu_wq_we),
      .wq_addr_o  (alu_wq_addr),
      .wq_data_o  (alu_wq_data),
      .wq_sat_o   (alu_wq_sat),
      .red_valid_o(red_valid_o),
      .red_data_o (red_data_o),
      .red_ready_i(red_ready_i),
      .idle_o     (alu_idle)
  );

  nk_lane_wrq #(
      .DEPTH(NK_LN_AWQ_DEPTH),
      .WORDS(1)
  ) u_alu_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (alu_wq_push && !tst_busy),
      .push_we_i  (alu_wq_we),
      .push_addr_i({1'b0, alu_wq_addr}),
      .push_data_i(alu_wq_data),
      .push_sat_i (alu_wq_sat),
      .count_o    (alu_wq_count),
      .wreq_o     (wreq[WR_ALU]),
      .waddr_o    (waddr[WR_ALU*VA+:VA]),
      .wdata_o    (wdata[WR_ALU*NK_LANE_W+:NK_LANE_W]),
      .wgnt_i     (wgnt[WR_ALU]),
      .done_o     (alu_done_o),
      .done_sat_o (alu_done_sat_o)
  );

  // ==========================================================================
  // MAC issue
  // ==========================================================================

  wire                  mac_accept = mac_valid_i && mac_ready_o;
  wire                  mac_uq_full;
  wire                  mac_uq_empty;
  wire [NK_LN_MQ_W+1:0] mac_head;
  wire                  mac_pop;

  // A test drives the MAC's passes itself, so its pops never reach the queues.
  wire                  mac_done_pass = mac_pop && !tst_busy;

  nk_lane_fifo #(
      .WIDTH(NK_LN_MQ_W + 2),
      .DEPTH(NK_LN_UQ_DEPTH)
  ) u_mac_uq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (mac_accept),
      .push_data_i({mac_need, mac_entry}),
      .pop_i      (mac_done_pass),
      .head_o     (mac_head),
      .full_o     (mac_uq_full),
      .empty_o    (mac_uq_empty)
  );

  assign mac_ready_o = !mac_uq_full && !tst_busy;

  assign rq_push[RD_MAC_A] = mac_accept;
  assign rq_push[RD_MAC_B] = mac_accept;
  assign rq_push[RD_MAC_C] = mac_accept && mac_need[0];
  assign rq_push[RD_MAC_D] = mac_accept && mac_need[1];
  assign rq_push_addr[RD_MAC_A*VA+:VA] = scratch_v0(mac_uop_i, mac_uop_i[NK_LN_U_VS1+:AW]);
  assign rq_push_addr[RD_MAC_B*VA+:VA] = scratch_v0(mac_uop_i, mac_uop_i[NK_LN_U_VS2+:AW]);
  assign rq_push_addr[RD_MAC_C*VA+:VA] = {1'b0, mac_uop_i[NK_LN_U_VD+:AW]};
  assign rq_push_addr[RD_MAC_D*VA+:VA] = scratch_old(
      mac_uop_i, mac_uop_i[NK_LN_U_VD+:AW] | {{(AW - 1) {1'b0}}, 1'b1}
  );

  // ---------------------------------------------------------------- accumulator copy
  // A chained multiply-accumulate reads back the words the MAC wrote a few
  // cycles earlier. Taking them from the copy leaves the banks to the vs2
  // stream, so bank conflicts cannot slow the accumulate chain.
  wire [1:0] acc_hit;
  wire [2*NK_LANE_W-1:0] acc_data;
  wire [WRITERS-1:0] written = wreq & wgnt;

  nk_lane_accbuf #(
      .OTHERS(3)
  ) u_accbuf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mac_valid_i  (written[WR_MAC1:WR_MAC0]),
      .mac_addr_i   ({waddr[WR_MAC1*VA+:AW], waddr[WR_MAC0*VA+:AW]}),
      .mac_data_i   (wdata[WR_MAC0*NK_LANE_W+:2*NK_LANE_W]),
      .other_valid_i({written[WR_XW], written[WR_LSW], written[WR_ALU]}),
      .other_addr_i ({waddr[WR_XW*VA+:AW], waddr[WR_LSW*VA+:AW], waddr[WR_ALU*VA+:AW]}),
      .rd_addr_i    ({rq_push_addr[RD_MAC_D*VA+:AW], rq_push_addr[RD_MAC_C*VA+:AW]}),
      .rd_hit_o     (acc_hit),
      .rd_data_o    (acc_data)
  );

  // ---------------------------------------------------------------- data pushed with the operand
  genvar fill;
  generate
    for (fill = 0; fill < READERS; fill = fill + 1) begin : g_fill
      if (fill == RD_ALU_A) begin : g_alu_a
        assign rq_fill[fill] = alu_uop_i[NK_LN_U_ASCALAR];
        assign rq_fill_data[fill*NK_LANE_W+:NK_LANE_W] = alu_scalar_word;
      end else if (fill == RD_MAC_A) begin : g_mac_a
        assign rq_fill[fill] = mac_uop_i[NK_LN_U_ASCALAR];
        assign rq_fill_data[fill*NK_LANE_W+:NK_LANE_W] = mac_scalar_word;
      end else if (fill == RD_MAC_C) begin : g_mac_c
        assign rq_fill[fill] = acc_hit[0];
        assign rq_fill_data[fill*NK_LANE_W+:NK_LANE_W] = acc_data[0+:NK_LANE_W];
      end else if (fill == RD_MAC_D) begin : g_mac_d
        assign rq_fill[fill] = acc_hit[1] && !mac_uop_i[NK_LN_U_SCR_OLD];
        assign rq_fill_data[fill*NK_LANE_W+:NK_LANE_W] = acc_data[NK_LANE_W+:NK_LANE_W];
      end else begin : g_none
        assign rq_fill[fill] = 1'b0;
        assign rq_fill_data[fill*NK_LANE_W+:NK_LANE_W] = {NK_LANE_W{1'b0}};
      end
    end
  endgenerate

  // ---------------------------------------------------------------- MAC passes
  // Every pass of a multi-pass word reads the queue heads, which are popped
  // with the last pass. The write-back slot is reserved at the first pass.
  wire [NK_LN_MQ_W-1:0] mac_head_entry = mac_head[NK_LN_MQ_W-1:0];
  wire [1:0] mac_head_need = mac_head[NK_LN_MQ_W+:2];
  wire mac_busy;
  wire [1:0] mac_inflight;
  wire [MWQ_CNT_W-1:0] mac_wq_count;
  wire mac_operands = rq_head_valid[RD_MAC_A] && rq_head_valid[RD_MAC_B] &&
      (!mac_head_need[0] || rq_head_valid[RD_MAC_C]) &&
      (!mac_head_need[1] || rq_head_valid[RD_MAC_D]);
  wire mac_credit = ({1'b0, mac_wq_count} + {{(MWQ_CNT_W - 1) {1'b0}}, mac_inflight}) <
      NK_LN_MWQ_DEPTH;
  wire mac_go = !mac_uq_empty && mac_operands && (mac_busy || mac_credit);

  assign rq_pop[RD_MAC_A] = mac_done_pass;
  assign rq_pop[RD_MAC_B] = mac_done_pass;
  assign rq_pop[RD_MAC_C] = mac_done_pass && mac_head_need[0];
  assign rq_pop[RD_MAC_D] = mac_done_pass && mac_head_need[1];

  wire                   mac_wq_push;
  wire [            1:0] mac_wq_we;
  wire [         AW-1:0] mac_wq_vd;
  wire [2*NK_LANE_W-1:0] mac_wq_data;
  wire                   mac_wq_sat;
  wire                   mac_idle;

  wire                   unit_mac_go;
  wire [ NK_LN_MQ_W-1:0] unit_mac_entry;
  wire [  NK_LANE_W-1:0] unit_mac_a;
  wire [  NK_LANE_W-1:0] unit_mac_b;
  wire [  NK_LANE_W-1:0] unit_mac_c;
  wire [  NK_LANE_W-1:0] unit_mac_d;

  nk_lane_mac u_mac (
      .clk_i     (clk_unit),
      .rst_ni    (rst_ni),
      .go_i      (unit_mac_go),
      .op_i      (unit_mac_entry[NK_LN_M_OP+:NK_LN_OP_W]),
      .sew_i     (unit_mac_entry[NK_LN_M_SEW+:NK_SEW_W]),
      .vxrm_i    (unit_mac_entry[NK_LN_M_VXRM+:NK_VXRM_W]),
      .vd_i      (unit_mac_entry[NK_LN_M_VD+:AW]),
      .en_i      (unit_mac_entry[NK_LN_M_EN+:8]),
      .a_i       (unit_mac_a),
      .b_i       (unit_mac_b),
      .c_i       (unit_mac_c),
      .d_i       (unit_mac_d),
      .busy_o    (mac_busy),
      .pop_o     (mac_pop),
      .inflight_o(mac_inflight),
      .wq_push_o (mac_wq_push),
      .wq_we_o   (mac_wq_we),
      .wq_vd_o   (mac_wq_vd),
      .wq_data_o (mac_wq_data),
      .wq_sat_o  (mac_wq_sat),
      .idle_o    (mac_idle)
  );

  nk_lane_wrq #(
      .DEPTH(NK_LN_MWQ_DEPTH),
      .WORDS(2)
  ) u_mac_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (mac_wq_push && !tst_busy),
      .push_we_i  (mac_wq_we),
      .push_addr_i({1'b0, mac_wq_vd}),
      .push_data_i(mac_wq_data),
      .push_sat_i (mac_wq_sat),
      .count_o    (mac_wq_count),
      .wreq_o     (wreq[WR_MAC1:WR_MAC0]),
      .waddr_o    (waddr[WR_MAC0*VA+:2*VA]),
      .wdata_o    (wdata[WR_MAC0*NK_LANE_W+:2*NK_LANE_W]),
      .wgnt_i     (wgnt[WR_MAC1:WR_MAC0]),
      .done_o     (mac_done_o),
      .done_sat_o (mac_done_sat_o)
  );

  // ==========================================================================
  // Load and store port
  // ==========================================================================

  assign rq_push[RD_LSR] = lsr_valid_i && lsr_ready_o;
  assign rq_push_addr[RD_LSR*VA+:VA] = {1'b0, lsr_addr_i};
  assign rq_pop[RD_LSR] = lsr_data_ready_i && rq_head_valid[RD_LSR];
  assign lsr_ready_o = !rq_full[RD_LSR];
  assign lsr_data_valid_o = rq_head_valid[RD_LSR];
  assign lsr_data_o = rq_head_data[RD_LSR*NK_LANE_W+:NK_LANE_W];

  wire lsw_full;
  wire lsw_empty;
  wire [AW-1:0] lsw_raddr;
  wire [AW-1:0] lsw_waddr;

  assign raddr[RD_LSM*VA+:VA] = {1'b0, lsw_raddr};
  assign waddr[WR_LSW*VA+:VA] = {1'b0, lsw_waddr};

  assign rq_push[RD_LSM] = 1'b0;
  assign rq_push_addr[RD_LSM*VA+:VA] = {VA{1'b0}};
  assign rq_pop[RD_LSM] = 1'b0;

  nk_lane_lsw u_lsw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (lsw_valid_i && lsw_ready_o),
      .push_addr_i (lsw_addr_i),
      .push_data_i (lsw_data_i),
      .push_be_i   (lsw_be_i),
      .full_o      (lsw_full),
      .empty_o     (lsw_empty),
      .rreq_o      (rreq[RD_LSM]),
      .raddr_o     (lsw_raddr),
      .rgnt_i      (rgnt[RD_LSM]),
      .bank_rdata_i(bank_rdata),
      .wreq_o      (wreq[WR_LSW]),
      .waddr_o     (lsw_waddr),
      .wdata_o     (wdata[WR_LSW*NK_LANE_W+:NK_LANE_W]),
      .wgnt_i      (wgnt[WR_LSW]),
      .done_o      (lsw_done_o)
  );

  assign lsw_ready_o = !lsw_full;

  // ==========================================================================
  // Cross-lane port
  // ==========================================================================

  generate
    for (port = 0; port < XR_PORTS; port = port + 1) begin : g_xr
      assign rq_push[RD_XR0+port] = xr_valid_i[port] && xr_ready_o[port];
      assign rq_push_addr[(RD_XR0+port)*VA+:VA] = {1'b0, xr_addr_i[port*AW+:AW]};
      assign rq_pop[RD_XR0+port] = xr_data_ready_i[port] && rq_head_valid[RD_XR0+port];
      assign xr_ready_o[port] = !rq_full[RD_XR0+port];
      assign xr_data_valid_o[port] = rq_head_valid[RD_XR0+port];
      assign xr_data_o[port*NK_LANE_W+:NK_LANE_W] =
          rq_head_data[(RD_XR0+port)*NK_LANE_W+:NK_LANE_W];
    end
  endgenerate

  wire [XW_CNT_W-1:0] xw_count;
  wire unused_xw_sat;

  nk_lane_wrq #(
      .DEPTH(NK_LN_XQ_DEPTH),
      .WORDS(1)
  ) u_xw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (xw_valid_i && xw_ready_o),
      .push_we_i  (1'b1),
      .push_addr_i(xw_addr_i),
      .push_data_i(xw_data_i),
      .push_sat_i (1'b0),
      .count_o    (xw_count),
      .wreq_o     (wreq[WR_XW]),
      .waddr_o    (waddr[WR_XW*VA+:VA]),
      .wdata_o    (wdata[WR_XW*NK_LANE_W+:NK_LANE_W]),
      .wgnt_i     (wgnt[WR_XW]),
      .done_o     (xw_done_o),
      .done_sat_o (unused_xw_sat)
  );

  assign xw_ready_o = (xw_count < NK_LN_XQ_DEPTH);

  // ==========================================================================
  // Lane test
  // ==========================================================================

  // The unit status below is read only while the units run on clk_i.
  wire unit_idle = alu_uq_empty && mac_uq_empty && alu_idle && mac_idle && !red_valid_o;

  nk_lane_test u_test (
      .clk_i         (clk_i),
      .clk_unit_i    (clk_unit),
      .rst_ni        (rst_ni),
      .tst_valid_i   (tst_valid_i),
      .tst_cmd_i     (tst_cmd_i),
      .tst_word_i    (tst_word_i),
      .tst_data_i    (tst_data_i),
      .tst_idle_i    (tst_idle_i),
      .tst_done_o    (tst_done_o),
      .tst_result_o  (tst_result_o),
      .unit_idle_i   (unit_idle),
      .work_pending_i(work_pending_i),
      .busy_o        (tst_busy),
      .sel_test_o    (tst_sel),
      .on_test_i     (tst_on),
      .alu_fire_i    (alu_fire),
      .alu_entry_i   (alu_head_entry),
      .alu_a_i       (rq_head_data[RD_ALU_A*NK_LANE_W+:NK_LANE_W]),
      .alu_b_i       (rq_head_data[RD_ALU_B*NK_LANE_W+:NK_LANE_W]),
      .alu_c_i       (rq_head_data[RD_ALU_C*NK_LANE_W+:NK_LANE_W]),
      .lane_idx_i    (lane_idx_i),
      .alu_fire_o    (unit_alu_fire),
      .alu_entry_o   (unit_alu_entry),
      .alu_a_o       (unit_alu_a),
      .alu_b_o       (unit_alu_b),
      .alu_c_o       (unit_alu_c),
      .lane_idx_o    (unit_lane_idx),
      .alu_push_i    (alu_wq_push),
      .alu_data_i    (alu_wq_data),
      .alu_sat_i     (alu_wq_sat),
      .mac_go_i      (mac_go),
      .mac_entry_i   (mac_head_entry),
      .mac_a_i       (rq_head_data[RD_MAC_A*NK_LANE_W+:NK_LANE_W]),
      .mac_b_i       (rq_head_data[RD_MAC_B*NK_LANE_W+:NK_LANE_W]),
      .mac_c_i       (rq_head_data[RD_MAC_C*NK_LANE_W+:NK_LANE_W]),
      .mac_d_i       (rq_head_data[RD_MAC_D*NK_LANE_W+:NK_LANE_W]),
      .mac_go_o      (unit_mac_go),
      .mac_entry_o   (unit_mac_entry),
      .mac_a_o       (unit_mac_a),
      .mac_b_o       (unit_mac_b),
      .mac_c_o       (unit_mac_c),
      .mac_d_o       (unit_mac_d),
      .mac_busy_i    (mac_busy),
      .mac_push_i    (mac_wq_push),
      .mac_data_i    (mac_wq_data),
      .mac_sat_i     (mac_wq_sat)
  );

  // ---------------------------------------------------------------- idle
  assign idle_o = unit_idle && !tst_busy && (&rq_empty) &&
      (alu_wq_count == {AWQ_CNT_W{1'b0}}) && (mac_wq_count == {MWQ_CNT_W{1'b0}}) &&
      (xw_count == {XW_CNT_W{1'b0}}) && lsw_empty;

  // The tile and slot are read only by testbench monitors bound into the lane.
  wire unused_bits = ^{tile_id_i, slot_i, unused_xw_sat, rq_push[RD_LSM], rq_pop[RD_LSM], rq_push_addr[RD_LSM*VA+:VA],
      rq_head_data[RD_LSM*NK_LANE_W+:NK_LANE_W], rq_fill[RD_LSM],
      rq_fill_data[RD_LSM*NK_LANE_W+:NK_LANE_W]};

endmodule
