// ============================================================================
// nk_axi_port.v : one mesh port of the AXI master
// ============================================================================

module nk_axi_port (
    clk_i,
    rst_ni,
    in_flit_valid_i,
    in_flit_i,
    in_credit_valid_o,
    in_credit_vc_o,
    out_flit_valid_o,
    out_flit_o,
    out_credit_valid_i,
    out_credit_vc_i,
    room_i,
    offer_valid_o,
    offer_o,
    offer_vc_o,
    take_i,
    take_slot_i,
    body_valid_o,
    body_ready_i,
    body_slot_o,
    body_lane_o,
    body_tail_o,
    body_o,
    busy_o,
    done_i,
    take_o,
    take_id_o,
    ctx_write_i,
    ctx_size_i,
    ctx_part_i,
    ctx_tag_i,
    ctx_srcx_i,
    ctx_vc_i,
    ctx_word_i,
    ctx_status_i,
    rd_req_o,
    rd_addr_o,
    rd_gnt_i,
    rd_data_i,
    free_o,
    free_id_o,
    free_part_o,
    free_srcx_o,
    free_status_o,
    rep_valid_o,
    rep_ready_i
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  parameter ROW = 0;

  localparam VCS = NK_VCS_PER_VNET;
  localparam IDS = 64;
  localparam ID_W = 6;
  localparam BEAT_W = 256;
  localparam RD_ADDR_W = ID_W + 1;
  localparam ENTRY_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam COUNT_W = 3;
  localparam WORD_SEL_W = NK_BLOCK_LSB - 3;
  localparam SLOT_W = 3;
  localparam LANE_W = NK_PAYLOAD_W;
  localparam [1:0] ROW_Y = ROW;

  input wire clk_i;
  input wire rst_ni;
  input wire in_flit_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  output wire in_credit_valid_o;
  output wire [NK_VCID_W-1:0] in_credit_vc_o;
  output wire out_flit_valid_o;
  output wire [NK_FLIT_W-1:0] out_flit_o;
  input wire out_credit_valid_i;
  input wire [NK_VCID_W-1:0] out_credit_vc_i;
  input wire [NK_PARTS-1:0] room_i;
  output wire offer_valid_o;
  output wire [ENTRY_W-1:0] offer_o;
  output wire offer_vc_o;
  input wire take_i;
  input wire [SLOT_W-1:0] take_slot_i;
  output wire body_valid_o;
  input wire body_ready_i;
  output wire [SLOT_W-1:0] body_slot_o;
  output wire [1:0] body_lane_o;
  output wire body_tail_o;
  output wire [NK_PAYLOAD_W-1:0] body_o;
  output reg [NK_PARTS-1:0] busy_o;
  input wire [IDS-1:0] done_i;
  output wire take_o;
  output wire [ID_W-1:0] take_id_o;
  input wire ctx_write_i;
  input wire [NK_SIZE_W-1:0] ctx_size_i;
  input wire [NK_PART_W-1:0] ctx_part_i;
  input wire [NK_TAG_W-1:0] ctx_tag_i;
  input wire [NK_NODE_X_W-1:0] ctx_srcx_i;
  input wire ctx_vc_i;
  input wire [WORD_SEL_W-1:0] ctx_word_i;
  input wire [NK_STATUS_W-1:0] ctx_status_i;
  output wire rd_req_o;
  output wire [RD_ADDR_W-1:0] rd_addr_o;
  input wire rd_gnt_i;
  input wire [BEAT_W-1:0] rd_data_i;
  output wire free_o;
  output wire [ID_W-1:0] free_id_o;
  output wire [NK_PART_W-1:0] free_part_o;
  output wire [NK_NODE_X_W-1:0] free_srcx_o;
  output wire [NK_STATUS_W-1:0] free_status_o;
  output wire rep_valid_o;
  input wire rep_ready_i;

  // ==========================================================================
  // Ejection buffers
  // ==========================================================================

  wire [VCS*ENTRY_W-1:0] ej_head;
  wire [VCS*COUNT_W-1:0] ej_count;
  wire [        VCS-1:0] ej_pop;

  nk_ep_buf u_ej (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_flit_valid_i  (in_flit_valid_i),
      .in_flit_i        (in_flit_i),
      .in_credit_valid_o(in_credit_valid_o),
      .in_credit_vc_o   (in_credit_vc_o),
      .head_o           (ej_head),
      .count_o          (ej_count),
      .pop_i            (ej_pop)
  );

  // ==========================================================================
  // Head offer and write data, one per VC
  // ==========================================================================

  // A head or single flit is offered to the partition queues straight from
  // the ejection buffer. When the head of a write is taken, the queue names
  // the slot that receives its data, and the body flits follow into it one
  // per cycle per row as they arrive, when the partition takes them.
  wire [   VCS-1:0] offerable;
  wire [   VCS-1:0] is_head;
  wire [   VCS-1:0] filling;
  wire [   VCS-1:0] take_vc;
  wire [   VCS-1:0] body_pop;
  wire              body_vc;
  reg               offer_prio_q;
  reg               body_prio_q;
  wire [SLOT_W-1:0] fill_slot    [0:VCS-1];
  wire [       1:0] fill_lane    [0:VCS-1];

  genvar v;
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_vc
      reg                    fill_q;
      reg  [     SLOT_W-1:0] slot_q;
      reg  [            1:0] lane_q;
      wire [NK_F_TYPE_W-1:0] ftype;
      wire [  NK_PART_W-1:0] part;
      wire                   nonempty;

      assign ftype = ej_head[v*ENTRY_W+NK_F_TYPE_LSB+:NK_F_TYPE_W];
      assign part = ej_head[v*ENTRY_W+NK_H_PART_LSB+:NK_PART_W];
      assign nonempty = ej_count[v*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}};

      assign is_head[v] = nonempty && !fill_q && ((ftype == NK_FT_HEAD) || (ftype == NK_FT_SINGLE));
      assign offerable[v] = is_head[v] && room_i[part];
      assign filling[v] = fill_q && nonempty;
      assign ej_pop[v] = take_vc[v] || body_pop[v];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          fill_q <= 1'b0;
          slot_q <= {SLOT_W{1'b0}};
          lane_q <= 2'd0;
        end else if (take_vc[v] && ftype == NK_FT_HEAD) begin
          fill_q <= 1'b1;
          slot_q <= take_slot_i;
          lane_q <= ej_head[v*ENTRY_W+NK_H_ADDR_LSB+4+:2];
        end else if (body_pop[v]) begin
          lane_q <= lane_q + 2'd1;
          if (ftype == NK_FT_TAIL) begin
            fill_q <= 1'b0;
          end
        end
      end

      assign fill_slot[v] = slot_q;
      assign fill_lane[v] = lane_q;
    end
  endgenerate

  // Alternate between the VCs when both can offer, and when both fill
  assign offer_vc_o    = (offerable[0] && offerable[1]) ? offer_prio_q : offerable[1];
  assign offer_valid_o = |offerable;
  assign offer_o       = ej_head[offer_vc_o*ENTRY_W+:ENTRY_W];
  assign take_vc[0]    = take_i && !offer_vc_o;
  assign take_vc[1]    = take_i && offer_vc_o;

  assign body_vc       = (filling[0] && filling[1]) ? body_prio_q : filling[1];
  assign body_valid_o  = |filling;
  assign body_pop[0]   = body_valid_o && body_ready_i && !body_vc;
  assign body_pop[1]   = body_valid_o && body_ready_i && body_vc;
  assign body_slot_o   = fill_slot[body_vc];
  assign body_lane_o   = fill_lane[body_vc];
  assign body_o        = ej_head[body_vc*ENTRY_W+NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W];
  assign body_tail_o   = ej_head[body_vc*ENTRY_W+NK_F_TYPE_LSB+:NK_F_TYPE_W] == NK_FT_TAIL;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_prio_q <= 1'b0;
      body_prio_q  <= 1'b0;
    end else begin
      if (offer_valid_o) begin
        offer_prio_q <= !offer_vc_o;
      end
      if (body_valid_o) begin
        body_prio_q <= !body_vc;
      end
    end
  end

  always @(*) begin : head_busy
    integer n;
    busy_o = {NK_PARTS{1'b0}};
    for (n = 0; n < VCS; n = n + 1) begin
      if (is_head[n]) begin
        busy_o[ej_head[n*ENTRY_W+NK_H_PART_LSB+:NK_PART_W]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Response pick
  // ==========================================================================

  reg [ID_W-1:0] eg_ptr_q;
  reg [ID_W-1:0] eg_pick;
  reg [ IDS-1:0] eg_upper;
  reg            eg_upper_any;

  always @(*) begin : response_pick
    integer i;
    for (i = 0; i < IDS; i = i + 1) begin
      eg_upper[i] = done_i[i] && (i >= eg_ptr_q);
    end
    eg_upper_any = |eg_upper;
    eg_pick      = {ID_W{1'b0}};
    for (i = IDS - 1; i >= 0; i = i - 1) begin
      if (eg_upper_any ? eg_upper[i] : done_i[i]) begin
        eg_pick = i[ID_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Response packetizer
  // ==========================================================================

  reg                    eg_active_q;
  reg  [       ID_W-1:0] eg_id_q;
  reg                    eg_write_q;
  reg  [  NK_SIZE_W-1:0] eg_size_q;
  reg  [  NK_PART_W-1:0] eg_part_q;
  reg  [   NK_TAG_W-1:0] eg_tag_q;
  reg  [NK_NODE_X_W-1:0] eg_dstx_q;
  reg                    eg_vc_q;
  reg  [ WORD_SEL_W-1:0] eg_word_q;
  reg  [NK_STATUS_W-1:0] eg_status_q;
  reg  [            2:0] eg_step_q;
  reg                    eg_rep_q;
  reg  [     BEAT_W-1:0] eg_buf_q;
  reg                    eg_buf_valid_q;
  reg                    eg_buf_beat_q;
  reg                    eg_pend_q;
  reg                    eg_pend_beat_q;
  reg  [NK_CREDIT_W-1:0] eg_credit_q    [0:VCS-1];

  reg  [            2:0] eg_flits;
  wire                   eg_is_ack;
  wire                   eg_need_data;
  wire [            2:0] eg_last;
  wire                   eg_is_last;
  wire [            1:0] eg_lane_cur;
  wire                   eg_cur_needs;
  wire                   eg_next_needs;
  wire                   eg_cur_beat;
  wire                   eg_next_beat;
  wire                   eg_eff_valid;
  wire                   eg_eff_beat;
  wire [     BEAT_W-1:0] eg_eff_data;
  wire                   eg_miss;
  wire                   eg_have;
  wire                   eg_credit_ok;
  wire                   eg_fire;
  wire                   eg_fire_last;
  wire                   eg_take;

  assign eg_is_ack    = eg_write_q;
  assign eg_need_data = !eg_is_ack && (eg_status_q == NK_ST_OK);

  always @(*) begin
    if (eg_is_ack || eg_size_q <= NK_SZ_8) begin
      eg_flits = 3'd1;
    end else if (eg_size_q == NK_SZ_16) begin
      eg_flits = 3'd2;
    end else if (eg_size_q == NK_SZ_32) begin
      eg_flits = 3'd3;
    end else begin
      eg_flits = 3'd5;
    end
  end

  // Flit k > 0 carries block lane addr[5:4] + k - 1. Only a 64-byte burst
  // has two beats, lanes 0 and 1 in beat 0 and lanes 2 and 3 in beat 1.
  assign eg_last = eg_flits - 3'd1;
  assign eg_is_last = eg_step_q == eg_last;
  assign eg_lane_cur = eg_word_q[2:1] + eg_step_q[1:0] - 2'd1;
  assign eg_cur_needs = eg_need_data && ((eg_flits == 3'd1) || (eg_step_q != 3'd0));
  assign eg_next_needs = eg_need_data && !eg_is_last;
  assign eg_cur_beat = (eg_size_q == NK_SZ_64) && (eg_step_q != 3'd0) && eg_lane_cur[1];
  assign eg_next_beat = (eg_size_q == NK_SZ_64) && eg_step_q[1];

  assign eg_eff_valid = eg_pend_q || eg_buf_valid_q;
  assign eg_eff_beat = eg_pend_q ? eg_pend_beat_q : eg_buf_beat_q;
  assign eg_eff_data = eg_pend_q ? rd_data_i : eg_buf_q;

  assign eg_miss = eg_cur_needs && !(eg_eff_valid && eg_eff_beat == eg_cur_beat);
  assign eg_have = !eg_miss;
  assign eg_credit_ok = eg_credit_q[eg_vc_q] != {NK_CREDIT_W{1'b0}};
  assign eg_fire = eg_active_q && eg_have && eg_credit_ok && !(eg_is_last && eg_rep_q);
  assign eg_fire_last = eg_fire && eg_is_last;
  assign eg_take = (!eg_active_q || eg_fire_last) && (|done_i);

  // ---------------------------------------------------------------- beat fetch
  assign rd_req_o  = eg_active_q &&
                     (eg_miss || (eg_fire && eg_next_needs &&
                                  !(eg_eff_valid && eg_eff_beat == eg_next_beat)));
  assign rd_addr_o = {eg_id_q, eg_miss ? eg_cur_beat : eg_next_beat};

  // ---------------------------------------------------------------- flit build
  reg  [NK_PAYLOAD_W-1:0] eg_payload;
  reg  [ NK_F_TYPE_W-1:0] eg_type;
  reg  [   NK_FLIT_W-1:0] eg_flit;

  always @(*) begin
    eg_payload = {NK_PAYLOAD_W{1'b0}};
    if (eg_step_q == 3'd0) begin
      eg_payload[NK_H_OP_LSB+:NK_H_OP_W]         = eg_is_ack ? NK_RSP_ACK : NK_RSP_DATA;
      eg_payload[NK_H_SIZE_LSB+:NK_H_SIZE_W]     = eg_size_q;
      eg_payload[NK_H_PART_LSB+:NK_PART_W]       = eg_part_q;
      eg_payload[NK_H_TAG_LSB+:NK_H_TAG_W]       = eg_tag_q;
      eg_payload[NK_H_SRCX_LSB+:NK_NODE_X_W]     = NK_X_WEST;
      eg_payload[NK_H_SRCY_LSB+:NK_NODE_Y_W]     = ROW_Y;
      eg_payload[NK_H_STATUS_LSB+:NK_H_STATUS_W] = eg_status_q;
      if (eg_flits == 3'd1 && eg_need_data) begin
        eg_payload[NK_H_DATA_LSB+:NK_WORD_W] = eg_eff_data[eg_word_q[1:0]*NK_WORD_W+:NK_WORD_W];
      end
    end else if (eg_need_data) begin
      eg_payload = eg_eff_data[eg_lane_cur[0]*LANE_W+:LANE_W];
    end

    if (eg_flits == 3'd1) begin
      eg_type = NK_FT_SINGLE;
    end else if (eg_step_q == 3'd0) begin
      eg_type = NK_FT_HEAD;
    end else if (eg_is_last) begin
      eg_type = NK_FT_TAIL;
    end else begin
      eg_type = NK_FT_BODY;
    end

    eg_flit                                 = {NK_FLIT_W{1'b0}};
    eg_flit[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W] = eg_payload;
    eg_flit[NK_F_TYPE_LSB+:NK_F_TYPE_W]     = eg_type;
    eg_flit[NK_F_VNET]                      = NK_VNET_RSP;
    eg_flit[NK_F_VC]                        = eg_vc_q;
    eg_flit[NK_F_DSTX_LSB+:NK_NODE_X_W]     = eg_dstx_q;
    eg_flit[NK_F_DSTY_LSB+:NK_NODE_Y_W]     = ROW_Y;
  end

  // ---------------------------------------------------------------- packetizer state
  reg                 out_valid_q;
  reg [NK_FLIT_W-1:0] out_flit_q;

  always @(posedge clk_i or negedge rst_ni) begin : packetizer_regs
    integer n;
    if (!rst_ni) begin
      eg_active_q    <= 1'b0;
      eg_step_q      <= 3'd0;
      eg_rep_q       <= 1'b0;
      eg_buf_valid_q <= 1'b0;
      eg_pend_q      <= 1'b0;
      eg_ptr_q       <= {ID_W{1'b0}};
      out_valid_q    <= 1'b0;
      for (n = 0; n < VCS; n = n + 1) begin
        eg_credit_q[n] <= NK_VC_DEPTH[NK_CREDIT_W-1:0];
      end
    end else begin
      out_valid_q <= eg_fire;

      eg_pend_q   <= rd_req_o && rd_gnt_i;
      if (eg_pend_q) begin
        eg_buf_valid_q <= 1'b1;
      end

      if (eg_fire) begin
        eg_step_q <= eg_step_q + 3'd1;
      end
      if (eg_fire_last) begin
        eg_active_q <= 1'b0;
      end
      if (rep_ready_i) begin
        eg_rep_q <= 1'b0;
      end

      if (eg_take) begin
        eg_active_q    <= 1'b1;
        eg_step_q      <= 3'd0;
        eg_buf_valid_q <= 1'b0;
        eg_rep_q       <= ctx_status_i != NK_ST_OK;
        eg_ptr_q       <= eg_pick + 1'b1;
      end

      for (n = 0; n < VCS; n = n + 1) begin
        if (out_credit_valid_i && out_credit_vc_i == {NK_VNET_RSP, n[0]}) begin
          if (!(eg_fire && eg_vc_q == n[0])) begin
            eg_credit_q[n] <= eg_credit_q[n] + 1'b1;
          end
        end else if (eg_fire && eg_vc_q == n[0]) begin
          eg_credit_q[n] <= eg_credit_q[n] - 1'b1;
        end
      end
    end
  end

  // The flit, beat and response registers load through clock gates.
  wire clk_flit;
  wire clk_beat;
  wire clk_take;

  nk_clk_gate u_flit_gate (
      .clk_i(clk_i),
      .en_i (eg_fire),
      .clk_o(clk_flit)
  );

  nk_clk_gate u_beat_gate (
      .clk_i(clk_i),
      .en_i (eg_pend_q),
      .clk_o(clk_beat)
  );

  nk_clk_gate u_take_gate (
      .clk_i(clk_i),
      .en_i (eg_take),
      .clk_o(clk_take)
  );

  always @(posedge clk_flit) begin
    out_flit_q <= eg_flit;
  end

  always @(posedge clk_beat) begin
    eg_buf_q      <= rd_data_i;
    eg_buf_beat_q <= eg_pend_beat_q;
  end

  always @(posedge clk_i) begin
    if (rd_req_o && rd_gnt_i) begin
      eg_pend_beat_q <= rd_addr_o[0];
    end
  end

  always @(posedge clk_take) begin
    eg_id_q     <= eg_pick;
    eg_write_q  <= ctx_write_i;
    eg_size_q   <= ctx_size_i;
    eg_part_q   <= ctx_part_i;
    eg_tag_q    <= ctx_tag_i;
    eg_dstx_q   <= ctx_srcx_i;
    eg_vc_q     <= ctx_vc_i;
    eg_word_q   <= ctx_word_i;
    eg_status_q <= ctx_status_i;
  end

  assign out_flit_valid_o = out_valid_q;
  assign out_flit_o       = out_flit_q;
  assign take_o           = eg_take;
  assign take_id_o        = eg_pick;
  assign free_o           = eg_fire_last;
  assign free_id_o        = eg_id_q;
  assign free_part_o      = eg_part_q;
  assign free_srcx_o      = eg_dstx_q;
  assign free_status_o    = eg_status_q;

  // ---------------------------------------------------------------- error report
  // The shared report register takes the partition, source and status from
  // the free outputs, and the operation and address from the ID context.
  assign rep_valid_o      = eg_active_q && eg_rep_q;

endmodule
