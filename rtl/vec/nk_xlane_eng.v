// ============================================================================
// nk_xlane_eng.v : slide, reshuffle, mask and reduction engine
// ============================================================================

module nk_xlane_eng (
    clk_i,
    rst_ni,
    lane_map_i,
    mapped_i,
    xl_valid_i,
    xl_ready_o,
    xl_uop_i,
    xl_done_o,
    xl_done_tag_o,
    xl_done_data_o,
    xr_valid_o,
    xr_ready_i,
    xr_addr_o,
    xr_data_valid_i,
    xr_data_i,
    xr_data_ready_o,
    xw_valid_o,
    xw_ready_i,
    xw_addr_o,
    xw_data_o,
    xw_done_i,
    red_valid_i,
    red_data_i,
    red_ready_o,
    v0_i,
    idle_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam SLOTS = NK_LANE_SLOTS;
  localparam XR = 3;
  localparam AW = NK_VRF_ADDR_W;
  localparam VA = NK_LN_ADDR_W;
  localparam IW = NK_LANE_IDX_W;
  localparam ACCEPT_DEPTH = 2;
  localparam READ_DEPTH = NK_LN_XQ_DEPTH;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_LN_MAP_W-1:0] lane_map_i;
  input wire [SLOTS-1:0] mapped_i;
  input wire xl_valid_i;
  output wire xl_ready_o;
  input wire [NK_XL_UOP_W-1:0] xl_uop_i;
  output wire xl_done_o;
  output wire [NK_LN_TAG_W-1:0] xl_done_tag_o;
  output wire [63:0] xl_done_data_o;
  output reg [SLOTS*XR-1:0] xr_valid_o;
  input wire [SLOTS*XR-1:0] xr_ready_i;
  output reg [SLOTS*XR*AW-1:0] xr_addr_o;
  input wire [SLOTS*XR-1:0] xr_data_valid_i;
  input wire [SLOTS*XR*NK_LANE_W-1:0] xr_data_i;
  output reg [SLOTS*XR-1:0] xr_data_ready_o;
  output wire [SLOTS-1:0] xw_valid_o;
  input wire [SLOTS-1:0] xw_ready_i;
  output wire [SLOTS*VA-1:0] xw_addr_o;
  output wire [SLOTS*NK_LANE_W-1:0] xw_data_o;
  input wire [SLOTS-1:0] xw_done_i;
  input wire [SLOTS-1:0] red_valid_i;
  input wire [SLOTS*NK_LANE_W-1:0] red_data_i;
  output wire [SLOTS-1:0] red_ready_o;
  input wire [SLOTS*NK_LN_MASK_BITS-1:0] v0_i;
  output wire idle_o;

  // ==========================================================================
  // Layout helpers
  // ==========================================================================

  // A mask word holds bit b of the group in lane b mod 4, bit b / 4.
  function automatic [255:0] linearize_mask;
    input [255:0] words;
    integer idx;
    begin
      linearize_mask = 256'd0;
      for (idx = 0; idx < 256; idx = idx + 1) begin
        linearize_mask[idx] = words[64*(idx&3)+(idx>>2)];
      end
    end
  endfunction

  function automatic [127:0] below;
    input [7:0] count;
    begin
      below = ~({128{1'b1}} << count);
    end
  endfunction

  // ==========================================================================
  // Accept and read issue
  // ==========================================================================

  wire [NK_XL_UOP_W-1:0] q1_head;
  wire                   q1_full;
  wire                   q1_empty;
  wire                   q1_pop;
  wire [NK_XL_UOP_W-1:0] q2_head;
  wire                   q2_full;
  wire                   q2_empty;
  wire                   q2_pop;

  nk_lane_fifo #(
      .WIDTH(NK_XL_UOP_W),
      .DEPTH(ACCEPT_DEPTH)
  ) u_q1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (xl_valid_i && xl_ready_o),
      .push_data_i(xl_uop_i),
      .pop_i      (q1_pop),
      .head_o     (q1_head),
      .full_o     (q1_full),
      .empty_o    (q1_empty)
  );

  assign xl_ready_o = !q1_full;

  // ---------------------------------------------------------------- read sets
  // Streams 0 and 1 carry sources, stream 2 the old destination. The
  // vmsbf family first reads its source, then one old destination word in
  // each of two more steps.
  function automatic [XR-1:0] read_set;
    input [NK_XL_OP_W-1:0] code;
    input s1v;
    input s2v;
    input [1:0] step;
    begin
      read_set = 0;
      case (code)
        NK_XL_SLIDE:                          read_set = {1'b1, s2v, s1v};
        NK_XL_RESHUF, NK_XL_MVXS, NK_XL_COPY: read_set = 3'b001;
        NK_XL_CPOP, NK_XL_FIRST:              read_set = 3'b011;
        NK_XL_MSBF, NK_XL_MSIF, NK_XL_MSOF:   read_set = (step == 2'd0) ? 3'b011 : 3'b100;
        NK_XL_IOTA:                           read_set = 3'b101;
        default:                              read_set = 3'b100;
      endcase
    end
  endfunction

  function automatic [1:0] last_step;
    input [NK_XL_OP_W-1:0] code;
    begin
      last_step = ((code == NK_XL_MSBF) || (code == NK_XL_MSIF) || (code == NK_XL_MSOF)) ?
          2'd2 : 2'd0;
    end
  endfunction

  function automatic [SLOTS-1:0] slot_set;
    input [NK_XL_OP_W-1:0] code;
    input [IW-1:0] copy_slot;
    input [SLOTS-1:0] mapped;
    begin
      slot_set = mapped;
      if (code == NK_XL_COPY) begin
        slot_set = {SLOTS{1'b0}};
        slot_set[copy_slot] = 1'b1;
      end
    end
  endfunction

  wire [NK_XL_OP_W-1:0] q1_op = q1_head[NK_XL_U_OP+:NK_XL_OP_W];
  wire [AW-1:0] q1_vd = q1_head[NK_XL_U_VD+:AW];
  wire [AW-1:0] q1_vs1 = q1_head[NK_XL_U_VS1+:AW];
  wire [AW-1:0] q1_vs2 = q1_head[NK_XL_U_VS2+:AW];
  reg [1:0] rd_step_q;
  wire [XR-1:0] rd_set = read_set(q1_op, q1_head[NK_XL_U_S1V], q1_head[NK_XL_U_S2V], rd_step_q);
  wire [SLOTS-1:0] rd_slots = slot_set(q1_op, q1_head[NK_XL_U_SCALAR+:IW], mapped_i);
  reg [AW*XR-1:0] rd_addr;
  reg rd_ok;
  integer slot_i;
  integer stream;

  always @* begin
    case (q1_op)
      NK_XL_SLIDE, NK_XL_RESHUF: rd_addr[0+:AW] = q1_vs1;
      NK_XL_MVXS:                rd_addr[0+:AW] = q1_vs2;
      NK_XL_IOTA: begin
        rd_addr[0+:AW] = {q1_vs2[AW-1:1], q1_head[NK_XL_U_MIDX+NK_LN_MIDX_W-1]};
      end
      NK_XL_COPY:                rd_addr[0+:AW] = q1_vd;
      default:                   rd_addr[0+:AW] = {q1_vs2[AW-1:1], 1'b0};
    endcase
    rd_addr[AW+:AW] = (q1_op == NK_XL_SLIDE) ? q1_vs2 : {q1_vs2[AW-1:1], 1'b1};
    if (last_step(q1_op) != 2'd0) begin
      rd_addr[2*AW+:AW] = {q1_vd[AW-1:1], rd_step_q[1]};
    end else begin
      rd_addr[2*AW+:AW] = q1_vd;
    end

    rd_ok = !q1_empty && (!q2_full || (rd_step_q != 2'd0));
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      for (stream = 0; stream < XR; stream = stream + 1) begin
        if (rd_slots[slot_i] && rd_set[stream] && !xr_ready_i[slot_i*XR+stream]) begin
          rd_ok = 1'b0;
        end
      end
    end

    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      for (stream = 0; stream < XR; stream = stream + 1) begin
        xr_valid_o[slot_i*XR+stream] = rd_ok && rd_slots[slot_i] && rd_set[stream];
        xr_addr_o[(slot_i*XR+stream)*AW+:AW] = rd_addr[stream*AW+:AW];
      end
    end
  end

  wire rd_last = (rd_step_q == last_step(q1_op));

  assign q1_pop = rd_ok && rd_last;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_step_q <= 2'd0;
    end else if (rd_ok) begin
      rd_step_q <= rd_last ? 2'd0 : rd_step_q + 2'd1;
    end
  end

  nk_lane_fifo #(
      .WIDTH(NK_XL_UOP_W),
      .DEPTH(READ_DEPTH)
  ) u_q2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rd_ok && (rd_step_q == 2'd0)),
      .push_data_i(q1_head),
      .pop_i      (q2_pop),
      .head_o     (q2_head),
      .full_o     (q2_full),
      .empty_o    (q2_empty)
  );

  // ==========================================================================
  // X1: gather, linearize, shift, count
  // ==========================================================================

  wire [NK_XL_OP_W-1:0] x_op = q2_head[NK_XL_U_OP+:NK_XL_OP_W];
  wire [NK_SEW_W-1:0] x_sew = q2_head[NK_XL_U_SEW+:NK_SEW_W];
  wire [NK_LN_MIDX_W-1:0] x_midx = q2_head[NK_XL_U_MIDX+:NK_LN_MIDX_W];
  wire [NK_VSTART_W-1:0] x_vstart = q2_head[NK_XL_U_VSTART+:NK_VSTART_W];
  wire [NK_VL_W-1:0] x_vl = q2_head[NK_XL_U_VL+:NK_VL_W];
  wire x_vm = q2_head[NK_XL_U_VM];
  wire x_red = (x_op >= NK_XL_REDSUM) && (x_op <= NK_XL_REDMAX);
  wire x_msf = (x_op == NK_XL_MSBF) || (x_op == NK_XL_MSIF) || (x_op == NK_XL_MSOF);
  reg [1:0] x_step_q;
  wire [XR-1:0] x_set = read_set(x_op, q2_head[NK_XL_U_S1V], q2_head[NK_XL_U_S2V], x_step_q);
  wire [SLOTS-1:0] x_slots = slot_set(x_op, q2_head[NK_XL_U_SCALAR+:IW], mapped_i);

  // ---------------------------------------------------------------- data in logical lane order
  reg [NK_LANES*NK_LANE_W-1:0] src0;
  reg [NK_LANES*NK_LANE_W-1:0] src1;
  reg [NK_LANES*NK_LANE_W-1:0] src2;
  reg [NK_LANES*NK_LN_MASK_BITS-1:0] en128;
  reg [IW-1:0] map_slot;
  reg [NK_LANE_W-1:0] copy_src;
  reg [9:0] lo_num;
  reg [10:0] hi_num;
  reg [7:0] body_lo;
  reg [7:0] body_hi;
  integer lane;

  always @* begin
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
      map_slot = lane_map_i[lane*IW+:IW];
      src0[lane*NK_LANE_W+:NK_LANE_W] = xr_data_i[(map_slot*XR+0)*NK_LANE_W+:NK_LANE_W];
      src1[lane*NK_LANE_W+:NK_LANE_W] = xr_data_i[(map_slot*XR+1)*NK_LANE_W+:NK_LANE_W];
      src2[lane*NK_LANE_W+:NK_LANE_W] = xr_data_i[(map_slot*XR+2)*NK_LANE_W+:NK_LANE_W];

      // Active elements: inside vstart..vl and, when masked, set in v0.
      lo_num = {1'b0, x_vstart} + 10'd3 - {8'd0, lane[1:0]};
      hi_num = {1'b0, x_vl} + 11'd3 - {9'd0, lane[1:0]};
      body_lo = ({1'b0, x_vstart} > {8'd0, lane[1:0]}) ? lo_num[9:2] : 8'd0;
      body_hi = ({1'b0, x_vl} > {9'd0, lane[1:0]}) ? hi_num[9:2] : 8'd0;
      en128[lane*NK_LN_MASK_BITS+:NK_LN_MASK_BITS] = below(body_hi) & ~below(body_lo) &
          (x_vm ? {NK_LN_MASK_BITS{1'b1}} : v0_i[map_slot*NK_LN_MASK_BITS+:NK_LN_MASK_BITS]);
    end
    copy_src = xr_data_i[(q2_head[NK_XL_U_SCALAR+:IW]*XR+0)*NK_LANE_W+:NK_LANE_W];
  end

  // ---------------------------------------------------------------- data ready
  // Lane partials of a reduction are read by the finish stage, so a second
  // reduction waits until the first has taken them.
  wire x1_free;
  wire x1_reducing;
  reg  x_data_ok;

  always @* begin
    x_data_ok = !q2_empty && !(x_red && x1_reducing);
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      for (stream = 0; stream < XR; stream = stream + 1) begin
        if (x_slots[slot_i] && x_set[stream] && !xr_data_valid_i[slot_i*XR+stream]) begin
          x_data_ok = 1'b0;
        end
      end
      if (x_red && x_slots[slot_i] && !red_valid_i[slot_i]) begin
        x_data_ok = 1'b0;
      end
    end
  end

  wire x1_fire = x_data_ok && x1_free;
  wire x1_last_step = (x_step_q == last_step(x_op));

  assign q2_pop = x1_fire && x1_last_step;

  always @* begin
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      for (stream = 0; stream < XR; stream = stream + 1) begin
        xr_data_ready_o[slot_i*XR+stream] = x1_fire && x_slots[slot_i] && x_set[stream];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_step_q <= 2'd0;
    end else if (x1_fire) begin
      x_step_q <= x1_last_step ? 2'd0 : x_step_q + 2'd1;
    end
  end

  // ---------------------------------------------------------------- slide window and mask counts
  wire [         255:0] lin_src0;
  wire [         255:0] slide_lin;
  wire [NK_LANES*8-1:0] lane_count;
  wire [  NK_LANES-1:0] lane_found;
  wire [NK_LANES*9-1:0] lane_first;
  wire [          31:0] iota_bits;
  wire [NK_LANES*8-1:0] slots_en;

  nk_xlane_gather u_gather (
      .sew_i       (x_sew),
      .s1v_i       (q2_head[NK_XL_U_S1V]),
      .s2v_i       (q2_head[NK_XL_U_S2V]),
      .shift_i     (q2_head[NK_XL_U_SHIFT+:NK_XL_SHIFT_W]),
      .ins_i       (q2_head[NK_XL_U_INS]),
      .ins_pos_i   (q2_head[NK_XL_U_INS_POS+:NK_XL_SHIFT_W]),
      .scalar_i    (q2_head[NK_XL_U_SCALAR+:64]),
      .midx_i      (x_midx),
      .src0_i      (src0),
      .src1_i      (src1),
      .en_i        (en128),
      .lin_src0_o  (lin_src0),
      .slide_lin_o (slide_lin),
      .lane_count_o(lane_count),
      .lane_found_o(lane_found),
      .lane_first_o(lane_first),
      .iota_bits_o (iota_bits),
      .slots_en_o  (slots_en)
  );

  // ---------------------------------------------------------------- X1 registers
  reg                           x1_valid_q;
  reg                           x1_last_q;
  reg  [       NK_XL_UOP_W-1:0] x1_uop_q;
  reg  [                 255:0] x1_linear_q;
  reg  [NK_LANES*NK_LANE_W-1:0] x1_old_q;
  reg  [                  31:0] x1_enable_q;
  reg  [        NK_LANES*8-1:0] x1_count_q;
  reg  [          NK_LANES-1:0] x1_found_q;
  reg  [        NK_LANES*9-1:0] x1_first_q;
  reg  [             SLOTS-1:0] x1_slots_q;

  wire                          x2_take;

  assign x1_free = !x1_valid_q || x2_take;

  // ---------------------------------------------------------------- first set element over all lanes
  reg       any_found;
  reg [8:0] first_elem;

  always @* begin
    any_found  = 1'b0;
    first_elem = 9'd0;
    for (lane = NK_LANES - 1; lane >= 0; lane = lane - 1) begin
      if (x1_found_q[lane] && (!any_found || (x1_first_q[lane*9+:9] < first_elem))) begin
        any_found  = 1'b1;
        first_elem = x1_first_q[lane*9+:9];
      end
    end
  end

  // ---------------------------------------------------------------- vmsbf, vmsif, vmsof
  // The source was counted in the first step. Each later step merges one
  // new mask word per lane into the old destination word just read.
  reg [127:0] new_mask;
  reg [  9:0] limit_num;
  reg [  7:0] limit;
  reg [127:0] lane_en;
  reg [255:0] set_words;

  always @* begin
    set_words = 256'd0;
    new_mask  = 128'd0;
    lane_en   = 128'd0;
    limit_num = 10'd0;
    limit     = 8'd0;
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
      // Elements 4j + lane below the first set element, in lane-local index j.
      limit_num = {1'b0, first_elem} + ((x_op == NK_XL_MSIF) ? 10'd4 : 10'd3) - {8'd0, lane[1:0]};
      limit = (({1'b0, first_elem} + ((x_op == NK_XL_MSIF) ? 10'd1 : 10'd0)) >
          {8'd0, lane[1:0]}) ? limit_num[9:2] : 8'd0;
      if (!any_found) begin
        new_mask = (x_op == NK_XL_MSOF) ? 128'd0 : {128{1'b1}};
      end else if (x_op == NK_XL_MSOF) begin
        new_mask = (first_elem[1:0] == lane[1:0]) ? (128'd1 << first_elem[8:2]) : 128'd0;
      end else begin
        new_mask = below(limit);
      end
      lane_en = en128[lane*NK_LN_MASK_BITS+:NK_LN_MASK_BITS];
      if (x_step_q[1]) begin
        set_words[lane*NK_LANE_W+:NK_LANE_W] = (new_mask[127:64] & lane_en[127:64]) |
            (src2[lane*NK_LANE_W+:NK_LANE_W] & ~lane_en[127:64]);
      end else begin
        set_words[lane*NK_LANE_W+:NK_LANE_W] = (new_mask[63:0] & lane_en[63:0]) |
            (src2[lane*NK_LANE_W+:NK_LANE_W] & ~lane_en[63:0]);
      end
    end
  end

  // ---------------------------------------------------------------- X1 capture
  // One 256-bit register holds what each operation hands on: the slide
  // window, the linear source, the merged mask words, the viota bits or
  // the word to copy.
  wire x1_hand_on = !x_msf || (x_step_q != 2'd0);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_valid_q <= 1'b0;
      x1_last_q  <= 1'b0;
      x1_uop_q   <= {NK_XL_UOP_W{1'b0}};
    end else begin
      if (x1_fire) begin
        x1_valid_q <= x1_hand_on;
        x1_last_q  <= x1_last_step;
        x1_uop_q   <= q2_head;
      end else if (x2_take) begin
        x1_valid_q <= 1'b0;
      end
    end
  end

  wire clk_x1;
  wire clk_count;

  nk_clk_gate u_x1_gate (
      .clk_i(clk_i),
      .en_i (x1_fire),
      .clk_o(clk_x1)
  );

  nk_clk_gate u_count_gate (
      .clk_i(clk_i),
      .en_i (x1_fire && (x_step_q == 2'd0)),
      .clk_o(clk_count)
  );

  always @(posedge clk_count) begin
    x1_count_q <= lane_count;
    x1_found_q <= lane_found;
    x1_first_q <= lane_first;
  end

  always @(posedge clk_x1) begin
    case (x_op)
      NK_XL_SLIDE:                        x1_linear_q <= slide_lin;
      NK_XL_MSBF, NK_XL_MSIF, NK_XL_MSOF: x1_linear_q <= set_words;
      NK_XL_IOTA:                         x1_linear_q <= {224'd0, iota_bits};
      NK_XL_COPY:                         x1_linear_q <= {192'd0, copy_src};
      default: begin
        x1_linear_q <= q2_head[NK_XL_U_MASK] ? linearize_mask(src0) : lin_src0;
      end
    endcase
    x1_old_q   <= src2;
    x1_enable_q    <= slots_en;
    x1_slots_q <= x_slots;
  end

  // ==========================================================================
  // X2, write stage and completion
  // ==========================================================================

  wire finish_idle;

  nk_xlane_finish u_finish (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .lane_map_i    (lane_map_i),
      .x1_valid_i    (x1_valid_q),
      .x1_last_i     (x1_last_q),
      .x1_uop_i      (x1_uop_q),
      .x1_linear_i   (x1_linear_q),
      .x1_old_i      (x1_old_q),
      .x1_enable_i   (x1_enable_q),
      .x1_count_i    (x1_count_q),
      .x1_slots_i    (x1_slots_q),
      .any_found_i   (any_found),
      .first_elem_i  (first_elem),
      .x2_take_o     (x2_take),
      .reducing_o    (x1_reducing),
      .red_data_i    (red_data_i),
      .red_ready_o   (red_ready_o),
      .xw_valid_o    (xw_valid_o),
      .xw_ready_i    (xw_ready_i),
      .xw_addr_o     (xw_addr_o),
      .xw_data_o     (xw_data_o),
      .xw_done_i     (xw_done_i),
      .xl_done_o     (xl_done_o),
      .xl_done_tag_o (xl_done_tag_o),
      .xl_done_data_o(xl_done_data_o),
      .idle_o        (finish_idle)
  );

  wire unused_bits = ^{lo_num[1:0], hi_num[10], hi_num[1:0], limit_num[1:0]};

  assign idle_o = q1_empty && q2_empty && !x1_valid_q && finish_idle;

endmodule
