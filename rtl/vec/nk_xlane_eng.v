// ============================================================================
// nk_xlane_eng.v : slide, reshuffle, mask and reduction engine
// ============================================================================

module nk_xlane_eng (
    clk_i,
    rst_ni,
    lane_map_i,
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
  `include "nk_lane_fn.vh"

  localparam SLOTS = NK_LANE_SLOTS;
  localparam XR = 3;
  localparam AW = NK_VRF_ADDR_W;
  localparam QDEPTH = 4;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_LN_MAP_W-1:0] lane_map_i;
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
  output wire [SLOTS*AW-1:0] xw_addr_o;
  output wire [SLOTS*NK_LANE_W-1:0] xw_data_o;
  input wire [SLOTS-1:0] xw_done_i;
  input wire [SLOTS-1:0] red_valid_i;
  input wire [SLOTS*NK_LANE_W-1:0] red_data_i;
  output reg [SLOTS-1:0] red_ready_o;
  input wire [SLOTS*NK_LN_MASK_BITS-1:0] v0_i;
  output wire idle_o;

  // ==========================================================================
  // Layout helpers
  // ==========================================================================

  function automatic [255:0] delinearize;
    input [255:0] linear;
    input [1:0] width;
    integer idx;
    begin
      delinearize = 0;
      for (idx = 0; idx < 32; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  delinearize[64*(idx&3)+8*(idx>>2)+:8] = linear[8*idx+:8];
          NK_SEW_16: delinearize[64*((idx>>1)&3)+8*(((idx>>3)<<1)+(idx&1))+:8] = linear[8*idx+:8];
          NK_SEW_32: delinearize[64*((idx>>2)&3)+8*(((idx>>4)<<2)+(idx&3))+:8] = linear[8*idx+:8];
          default:   delinearize[64*((idx>>3)&3)+8*(idx&7)+:8] = linear[8*idx+:8];
        endcase
      end
    end
  endfunction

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

  function automatic [255:0] delinearize_mask;
    input [255:0] linear;
    integer idx;
    begin
      delinearize_mask = 256'd0;
      for (idx = 0; idx < 256; idx = idx + 1) begin
        delinearize_mask[64*(idx&3)+(idx>>2)] = linear[idx];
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
      .DEPTH(QDEPTH)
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
  // Streams 0 and 1 carry sources, stream 2 the old destination.
  function automatic [XR-1:0] read_set;
    input [NK_XL_OP_W-1:0] code;
    input s1v;
    input s2v;
    input step;
    begin
      read_set = 0;
      case (code)
        NK_XL_SLIDE:                          read_set = {1'b1, s2v, s1v};
        NK_XL_RESHUF, NK_XL_MVXS, NK_XL_COPY: read_set = 3'b001;
        NK_XL_CPOP, NK_XL_FIRST:              read_set = 3'b011;
        NK_XL_MSBF, NK_XL_MSIF, NK_XL_MSOF:   read_set = step ? 3'b100 : 3'b111;
        NK_XL_IOTA:                           read_set = 3'b101;
        default:                              read_set = 3'b100;
      endcase
    end
  endfunction

  function automatic two_steps;
    input [NK_XL_OP_W-1:0] code;
    begin
      two_steps = (code == NK_XL_MSBF) || (code == NK_XL_MSIF) || (code == NK_XL_MSOF);
    end
  endfunction

  function automatic [SLOTS-1:0] slot_set;
    input [NK_XL_OP_W-1:0] code;
    input [NK_LANE_IDX_W-1:0] copy_slot;
    input [NK_LN_MAP_W-1:0] map;
    integer idx;
    begin
      slot_set = {SLOTS{1'b0}};
      if (code == NK_XL_COPY) begin
        slot_set[copy_slot] = 1'b1;
      end else begin
        for (idx = 0; idx < NK_LANES; idx = idx + 1) begin
          slot_set[map[idx*NK_LANE_IDX_W+:NK_LANE_IDX_W]] = 1'b1;
        end
      end
    end
  endfunction

  wire [NK_XL_OP_W-1:0] q1_op = q1_head[NK_XL_U_OP+:NK_XL_OP_W];
  wire [AW-1:0] q1_vd = q1_head[NK_XL_U_VD+:AW];
  wire [AW-1:0] q1_vs1 = q1_head[NK_XL_U_VS1+:AW];
  wire [AW-1:0] q1_vs2 = q1_head[NK_XL_U_VS2+:AW];
  reg rd_step_q;
  wire [XR-1:0] rd_set = read_set(q1_op, q1_head[NK_XL_U_S1V], q1_head[NK_XL_U_S2V], rd_step_q);
  wire [SLOTS-1:0] rd_slots = slot_set(q1_op, q1_head[NK_XL_U_SCALAR+:NK_LANE_IDX_W], lane_map_i);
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
    if (two_steps(q1_op)) begin
      rd_addr[2*AW+:AW] = {q1_vd[AW-1:1], rd_step_q};
    end else begin
      rd_addr[2*AW+:AW] = q1_vd;
    end

    rd_ok = !q1_empty && (!q2_full || rd_step_q);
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

  wire rd_last_step = !two_steps(q1_op) || rd_step_q;

  assign q1_pop = rd_ok && rd_last_step;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_step_q <= 1'b0;
    end else if (rd_ok) begin
      rd_step_q <= !rd_last_step;
    end
  end

  nk_lane_fifo #(
      .WIDTH(NK_XL_UOP_W),
      .DEPTH(QDEPTH)
  ) u_q2 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rd_ok && !rd_step_q),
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
  reg x_step_q;
  wire [XR-1:0] x_set = read_set(x_op, q2_head[NK_XL_U_S1V], q2_head[NK_XL_U_S2V], x_step_q);
  wire [SLOTS-1:0] x_slots = slot_set(x_op, q2_head[NK_XL_U_SCALAR+:NK_LANE_IDX_W], lane_map_i);

  // ---------------------------------------------------------------- data in logical lane order
  reg [NK_LANES*NK_LANE_W-1:0] src0;
  reg [NK_LANES*NK_LANE_W-1:0] src1;
  reg [NK_LANES*NK_LANE_W-1:0] src2;
  reg [NK_LANES*NK_LANE_W-1:0] partial;
  reg [NK_LANES*NK_LN_MASK_BITS-1:0] en128;
  reg [NK_LANE_IDX_W-1:0] map_slot;
  reg [NK_LANE_W-1:0] copy_src;
  reg [9:0] lo_num;
  reg [10:0] hi_num;
  reg [7:0] body_lo;
  reg [7:0] body_hi;
  integer lane;

  always @* begin
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
      map_slot = lane_map_i[lane*NK_LANE_IDX_W+:NK_LANE_IDX_W];
      src0[lane*NK_LANE_W+:NK_LANE_W] = xr_data_i[(map_slot*XR+0)*NK_LANE_W+:NK_LANE_W];
      src1[lane*NK_LANE_W+:NK_LANE_W] = xr_data_i[(map_slot*XR+1)*NK_LANE_W+:NK_LANE_W];
      src2[lane*NK_LANE_W+:NK_LANE_W] = xr_data_i[(map_slot*XR+2)*NK_LANE_W+:NK_LANE_W];
      partial[lane*NK_LANE_W+:NK_LANE_W] = red_data_i[map_slot*NK_LANE_W+:NK_LANE_W];

      // Active elements: inside vstart..vl and, when masked, set in v0.
      lo_num = {1'b0, x_vstart} + 10'd3 - {8'd0, lane[1:0]};
      hi_num = {1'b0, x_vl} + 11'd3 - {9'd0, lane[1:0]};
      body_lo = ({1'b0, x_vstart} > {8'd0, lane[1:0]}) ? lo_num[9:2] : 8'd0;
      body_hi = ({1'b0, x_vl} > {9'd0, lane[1:0]}) ? hi_num[9:2] : 8'd0;
      en128[lane*NK_LN_MASK_BITS+:NK_LN_MASK_BITS] = below(body_hi) & ~below(body_lo) &
          (x_vm ? {NK_LN_MASK_BITS{1'b1}} : v0_i[map_slot*NK_LN_MASK_BITS+:NK_LN_MASK_BITS]);
    end
    copy_src = xr_data_i[(q2_head[NK_XL_U_SCALAR+:NK_LANE_IDX_W]*XR+0)*NK_LANE_W+:NK_LANE_W];
  end

  // ---------------------------------------------------------------- data ready
  reg x_data_ok;

  always @* begin
    x_data_ok = !q2_empty;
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

  wire x1_free;
  wire x1_fire = x_data_ok && x1_free;
  wire x1_last_step = !two_steps(x_op) || x_step_q;

  assign q2_pop = x1_fire && x1_last_step;

  always @* begin
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      for (stream = 0; stream < XR; stream = stream + 1) begin
        xr_data_ready_o[slot_i*XR+stream] = x1_fire && x_slots[slot_i] && x_set[stream];
      end
      red_ready_o[slot_i] = x1_fire && x_red && x_slots[slot_i];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_step_q <= 1'b0;
    end else if (x1_fire) begin
      x_step_q <= !x1_last_step;
    end
  end

  integer                  j;

  // ---------------------------------------------------------------- slide window and mask counts
  wire    [         255:0] lin_src0;
  wire    [         255:0] slide_lin;
  wire    [NK_LANES*8-1:0] lane_count;
  wire    [  NK_LANES-1:0] lane_found;
  wire    [NK_LANES*9-1:0] lane_first;
  wire    [      6*32-1:0] iota_prefix;
  wire    [           5:0] iota_total;
  wire    [NK_LANES*8-1:0] slots_en;

  nk_xlane_gather u_gather (
      .sew_i        (x_sew),
      .s1v_i        (q2_head[NK_XL_U_S1V]),
      .s2v_i        (q2_head[NK_XL_U_S2V]),
      .shift_i      (q2_head[NK_XL_U_SHIFT+:NK_XL_SHIFT_W]),
      .ins_i        (q2_head[NK_XL_U_INS]),
      .ins_pos_i    (q2_head[NK_XL_U_INS_POS+:NK_XL_SHIFT_W]),
      .scalar_i     (q2_head[NK_XL_U_SCALAR+:64]),
      .midx_i       (x_midx),
      .src0_i       (src0),
      .src1_i       (src1),
      .en_i         (en128),
      .lin_src0_o   (lin_src0),
      .slide_lin_o  (slide_lin),
      .lane_count_o (lane_count),
      .lane_found_o (lane_found),
      .lane_first_o (lane_first),
      .iota_prefix_o(iota_prefix),
      .iota_total_o (iota_total),
      .slots_en_o   (slots_en)
  );

  // ---------------------------------------------------------------- first level of the reduction tree
  wire [63:0] tree_left;
  wire [63:0] tree_right;

  nk_xlane_redop u_tree_left (
      .op_i (x_op[2:0]),
      .sew_i(x_sew),
      .a_i  (partial[0+:NK_LANE_W]),
      .b_i  (partial[NK_LANE_W+:NK_LANE_W]),
      .res_o(tree_left)
  );

  nk_xlane_redop u_tree_right (
      .op_i (x_op[2:0]),
      .sew_i(x_sew),
      .a_i  (partial[2*NK_LANE_W+:NK_LANE_W]),
      .b_i  (partial[3*NK_LANE_W+:NK_LANE_W]),
      .res_o(tree_right)
  );

  // ---------------------------------------------------------------- X1 registers
  reg                                 x1_valid_q;
  reg  [             NK_XL_UOP_W-1:0] x1_uop_q;
  reg  [                       255:0] x1_lin_q;
  reg  [      NK_LANES*NK_LANE_W-1:0] x1_old_q;
  reg  [      NK_LANES*NK_LANE_W-1:0] x1_old_hi_q;
  reg  [                        31:0] x1_en_q;
  reg  [              NK_LANES*8-1:0] x1_count_q;
  reg  [                NK_LANES-1:0] x1_found_q;
  reg  [              NK_LANES*9-1:0] x1_first_q;
  reg  [NK_LANES*NK_LN_MASK_BITS-1:0] x1_en128_q;
  reg  [                    6*32-1:0] x1_prefix_q;
  reg  [                         5:0] x1_total_q;
  reg  [                        63:0] x1_left_q;
  reg  [                        63:0] x1_right_q;
  reg  [                        63:0] x1_copy_q;
  reg  [                   SLOTS-1:0] x1_slots_q;

  wire                                x2_take;

  assign x1_free = !x1_valid_q || x2_take;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x1_valid_q <= 1'b0;
      x1_uop_q   <= {NK_XL_UOP_W{1'b0}};
    end else begin
      if (x1_fire) begin
        x1_valid_q <= x1_last_step;
        x1_uop_q   <= q2_head;
      end else if (x2_take) begin
        x1_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (x1_fire) begin
      if (!x_step_q) begin
        if (x_op == NK_XL_SLIDE) begin
          x1_lin_q <= slide_lin;
        end else if (q2_head[NK_XL_U_MASK]) begin
          x1_lin_q <= linearize_mask(src0);
        end else begin
          x1_lin_q <= lin_src0;
        end
        x1_old_q <= src2;
      end else begin
        x1_old_hi_q <= src2;
      end
      x1_en_q <= slots_en;
      if (!x_step_q) begin
        x1_count_q  <= lane_count;
        x1_found_q  <= lane_found;
        x1_first_q  <= lane_first;
        x1_en128_q  <= en128;
        x1_prefix_q <= iota_prefix;
        x1_total_q  <= iota_total;
        x1_left_q   <= tree_left;
        x1_right_q  <= tree_right;
        x1_copy_q   <= copy_src;
        x1_slots_q  <= x_slots;
      end
    end
  end

  // ==========================================================================
  // X2: finish, merge and hand words to the write stage
  // ==========================================================================

  wire [NK_XL_OP_W-1:0] y_op = x1_uop_q[NK_XL_U_OP+:NK_XL_OP_W];
  wire [NK_SEW_W-1:0] y_sew = x1_uop_q[NK_XL_U_SEW+:NK_SEW_W];
  wire [NK_SEW_W-1:0] y_sew_to = x1_uop_q[NK_XL_U_SEW_TO+:NK_SEW_W];
  wire [AW-1:0] y_vd = x1_uop_q[NK_XL_U_VD+:AW];
  wire y_red = (y_op >= NK_XL_REDSUM) && (y_op <= NK_XL_REDMAX);
  wire y_msf = (y_op == NK_XL_MSBF) || (y_op == NK_XL_MSIF) || (y_op == NK_XL_MSOF);

  reg [2:0] y_step_q;
  reg [63:0] red_acc_q;
  reg [9:0] iota_base_q;
  wire w_free;
  wire cq_room;

  // ---------------------------------------------------------------- reduction: second level and folds
  reg [63:0] fold_a;
  reg [63:0] fold_b;
  wire [63:0] fold_res;
  reg [2:0] folds;

  always @* begin
    case (y_sew)
      NK_SEW_8:  folds = 3'd3;
      NK_SEW_16: folds = 3'd2;
      NK_SEW_32: folds = 3'd1;
      default:   folds = 3'd0;
    endcase
    if (y_step_q == 3'd0) begin
      fold_a = x1_left_q;
      fold_b = x1_right_q;
    end else begin
      fold_a = red_acc_q;
      fold_b = red_acc_q >> (7'd64 >> y_step_q);
    end
  end

  nk_xlane_redop u_tree_root (
      .op_i (y_op[2:0]),
      .sew_i(y_sew),
      .a_i  (fold_a),
      .b_i  (fold_b),
      .res_o(fold_res)
  );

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

  // ---------------------------------------------------------------- words per operation
  reg [NK_LANES*NK_LANE_W-1:0] y_words;
  reg [                  63:0] y_data;
  reg                          y_finish;
  reg                          y_write;
  reg [                  10:0] lane_sum;
  reg [                 127:0] new_mask;
  reg [                   9:0] limit_num;
  reg [                   7:0] limit;
  reg [                   9:0] iota_base;
  reg [                   9:0] iota_value;
  reg [                  63:0] keep;
  reg [                 127:0] lane_en;
  reg [                  63:0] old_word;

  always @* begin
    y_words    = {NK_LANES * NK_LANE_W{1'b0}};
    y_data     = 64'd0;
    y_finish   = 1'b1;
    y_write    = 1'b1;
    lane_sum   = 11'd0;
    new_mask   = 128'd0;
    limit_num  = 10'd0;
    limit      = 8'd0;
    iota_base  = x1_uop_q[NK_XL_U_FIRST] ? 10'd0 : iota_base_q;
    iota_value = 10'd0;
    keep       = 64'd0;
    lane_en    = 128'd0;
    old_word   = 64'd0;
    case (y_op)
      NK_XL_SLIDE: begin
        y_words = delinearize(x1_lin_q, y_sew);
        for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
          keep = slot_bits(x1_en_q[lane*8+:8], y_sew);
          y_words[lane*NK_LANE_W+:NK_LANE_W] = (y_words[lane*NK_LANE_W+:NK_LANE_W] & keep) |
              (x1_old_q[lane*NK_LANE_W+:NK_LANE_W] & ~keep);
        end
      end
      NK_XL_RESHUF: begin
        y_words = x1_uop_q[NK_XL_U_MASK_TO] ? delinearize_mask(x1_lin_q) :
            delinearize(x1_lin_q, y_sew_to);
      end
      NK_XL_MVXS: begin
        y_write = 1'b0;
        case (y_sew)
          NK_SEW_8:  y_data = {{56{x1_lin_q[7]}}, x1_lin_q[7:0]};
          NK_SEW_16: y_data = {{48{x1_lin_q[15]}}, x1_lin_q[15:0]};
          NK_SEW_32: y_data = {{32{x1_lin_q[31]}}, x1_lin_q[31:0]};
          default:   y_data = x1_lin_q[63:0];
        endcase
      end
      NK_XL_CPOP: begin
        y_write = 1'b0;
        for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
          lane_sum = lane_sum + {3'd0, x1_count_q[lane*8+:8]};
        end
        y_data = {53'd0, lane_sum};
      end
      NK_XL_FIRST: begin
        y_write = 1'b0;
        y_data  = any_found ? {55'd0, first_elem} : {64{1'b1}};
      end
      NK_XL_MSBF, NK_XL_MSIF, NK_XL_MSOF: begin
        y_finish = (y_step_q == 3'd1);
        for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
          // Elements 4j + lane below the first set element, in lane-local index j.
          limit_num = {1'b0, first_elem} + ((y_op == NK_XL_MSIF) ? 10'd4 : 10'd3) -
              {8'd0, lane[1:0]};
          limit = (({1'b0, first_elem} + ((y_op == NK_XL_MSIF) ? 10'd1 : 10'd0)) >
              {8'd0, lane[1:0]}) ? limit_num[9:2] : 8'd0;
          if (!any_found) begin
            new_mask = (y_op == NK_XL_MSOF) ? 128'd0 : {128{1'b1}};
          end else if (y_op == NK_XL_MSOF) begin
            new_mask = (first_elem[1:0] == lane[1:0]) ? (128'd1 << first_elem[8:2]) : 128'd0;
          end else begin
            new_mask = below(limit);
          end
          lane_en = x1_en128_q[lane*NK_LN_MASK_BITS+:NK_LN_MASK_BITS];
          if (y_step_q == 3'd0) begin
            old_word = x1_old_q[lane*NK_LANE_W+:NK_LANE_W];
            y_words[lane*NK_LANE_W+:NK_LANE_W] = (new_mask[63:0] & lane_en[63:0]) |
                (old_word & ~lane_en[63:0]);
          end else begin
            old_word = x1_old_hi_q[lane*NK_LANE_W+:NK_LANE_W];
            y_words[lane*NK_LANE_W+:NK_LANE_W] = (new_mask[127:64] & lane_en[127:64]) |
                (old_word & ~lane_en[127:64]);
          end
        end
      end
      NK_XL_IOTA: begin
        for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
          for (j = 0; j < 8; j = j + 1) begin
            iota_value = iota_base + {4'd0, x1_prefix_q[6*(4*j+lane)+:6]};
            case (y_sew)
              NK_SEW_8:  y_words[lane*NK_LANE_W+8*j+:8] = iota_value[7:0];
              NK_SEW_16: if (j < 4) y_words[lane*NK_LANE_W+16*j+:16] = {6'd0, iota_value};
              NK_SEW_32: if (j < 2) y_words[lane*NK_LANE_W+32*j+:32] = {22'd0, iota_value};
              default:   if (j < 1) y_words[lane*NK_LANE_W+:64] = {54'd0, iota_value};
            endcase
          end
          keep = slot_bits(x1_en_q[lane*8+:8], y_sew);
          y_words[lane*NK_LANE_W+:NK_LANE_W] = (y_words[lane*NK_LANE_W+:NK_LANE_W] & keep) |
              (x1_old_q[lane*NK_LANE_W+:NK_LANE_W] & ~keep);
        end
      end
      NK_XL_COPY: y_words[0+:NK_LANE_W] = x1_copy_q;
      default: begin
        // Reduction: fold until slot 0 holds the result, then merge it into lane 0.
        y_finish = (y_step_q == folds);
        keep = slot_bits(8'h01, y_sew);
        y_words[0+:NK_LANE_W] = (fold_res & keep) | (x1_old_q[0+:NK_LANE_W] & ~keep);
      end
    endcase
  end

  // X2 takes one cycle per step and waits for a free write stage when it writes.
  wire y_step_write = y_write && (!y_red || y_finish);
  wire y_go = x1_valid_q && (!y_step_write || w_free) && (!y_finish || cq_room);

  assign x2_take = y_go && y_finish;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_step_q    <= 3'd0;
      iota_base_q <= 10'd0;
    end else if (y_go) begin
      y_step_q <= y_finish ? 3'd0 : y_step_q + 3'd1;
      if (y_op == NK_XL_IOTA) begin
        iota_base_q <= iota_base + {4'd0, x1_total_q};
      end
    end
  end

  always @(posedge clk_i) begin
    if (y_go && y_red) begin
      red_acc_q <= fold_res;
    end
  end

  // ==========================================================================
  // Write stage and completion
  // ==========================================================================

  reg  [          SLOTS-1:0] w_pending_q;
  reg  [       SLOTS*AW-1:0] w_addr_q;
  reg  [SLOTS*NK_LANE_W-1:0] w_data_q;
  wire [          SLOTS-1:0] w_left = w_pending_q & ~xw_ready_i;
  reg  [          SLOTS-1:0] y_slots;
  reg  [  NK_LANE_IDX_W-1:0] y_slot;
  reg  [        SLOTS*2-1:0] y_need;

  assign w_free = (w_left == {SLOTS{1'b0}});

  always @* begin
    y_slots = {SLOTS{1'b0}};
    y_need  = {(SLOTS * 2) {1'b0}};
    if (y_op == NK_XL_COPY) begin
      y_slot = x1_uop_q[NK_XL_U_SCALAR+4+:NK_LANE_IDX_W];
      y_slots[y_slot] = 1'b1;
    end else if (y_red) begin
      y_slot = lane_map_i[0+:NK_LANE_IDX_W];
      y_slots[y_slot] = 1'b1;
    end else begin
      y_slot  = 3'd0;
      y_slots = x1_slots_q;
    end
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      if (y_write && y_slots[slot_i]) begin
        y_need[slot_i*2+:2] = y_msf ? 2'd2 : 2'd1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_pending_q <= {SLOTS{1'b0}};
    end else if (y_go && y_step_write) begin
      w_pending_q <= y_slots;
    end else begin
      w_pending_q <= w_left;
    end
  end

  always @(posedge clk_i) begin
    if (y_go && y_step_write) begin
      for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
        w_addr_q[slot_i*AW+:AW] <= y_msf ? {y_vd[AW-1:1], y_step_q[0]} : y_vd;
        w_data_q[slot_i*NK_LANE_W+:NK_LANE_W] <= {NK_LANE_W{1'b0}};
      end
      if ((y_op == NK_XL_COPY) || y_red) begin
        w_data_q[y_slot*NK_LANE_W+:NK_LANE_W] <= y_words[0+:NK_LANE_W];
      end else begin
        for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
          w_data_q[lane_map_i[lane*NK_LANE_IDX_W+:NK_LANE_IDX_W]*NK_LANE_W+:NK_LANE_W] <=
              y_words[lane*NK_LANE_W+:NK_LANE_W];
        end
      end
    end
  end

  assign xw_valid_o = w_pending_q;
  assign xw_addr_o  = w_addr_q;
  assign xw_data_o  = w_data_q;

  // ---------------------------------------------------------------- completion queue
  localparam CQ_W = NK_LN_TAG_W + 64 + SLOTS * 2;

  wire [   CQ_W-1:0] cq_head;
  wire               cq_full;
  wire               cq_empty;
  reg  [SLOTS*4-1:0] done_cnt_q;
  reg  [SLOTS*4-1:0] done_cnt;
  reg                cq_ok;
  wire               cq_pop;

  assign cq_room = !cq_full;

  nk_lane_fifo #(
      .WIDTH(CQ_W),
      .DEPTH(QDEPTH)
  ) u_cq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (x2_take),
      .push_data_i({y_need, y_data, x1_uop_q[NK_XL_U_TAG+:NK_LN_TAG_W]}),
      .pop_i      (cq_pop),
      .head_o     (cq_head),
      .full_o     (cq_full),
      .empty_o    (cq_empty)
  );

  always @* begin
    cq_ok = !cq_empty;
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      done_cnt[slot_i*4+:4] = done_cnt_q[slot_i*4+:4] + {3'd0, xw_done_i[slot_i]};
      if (done_cnt[slot_i*4+:4] < {2'b0, cq_head[NK_LN_TAG_W+64+2*slot_i+:2]}) begin
        cq_ok = 1'b0;
      end
    end
  end

  assign cq_pop = cq_ok;

  reg [SLOTS*4-1:0] done_cnt_next;

  always @* begin
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      done_cnt_next[slot_i*4+:4] = done_cnt[slot_i*4+:4] -
          (cq_pop ? {2'b0, cq_head[NK_LN_TAG_W+64+2*slot_i+:2]} : 4'd0);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_cnt_q <= {(SLOTS * 4) {1'b0}};
    end else begin
      done_cnt_q <= done_cnt_next;
    end
  end

  assign xl_done_o      = cq_pop;
  assign xl_done_tag_o  = cq_head[0+:NK_LN_TAG_W];
  assign xl_done_data_o = cq_head[NK_LN_TAG_W+:64];

  wire unused_bits = ^{lo_num[1:0], hi_num[10], hi_num[1:0], limit_num[1:0]};

  assign idle_o = q1_empty && q2_empty && !x1_valid_q && (w_pending_q == {SLOTS{1'b0}}) && cq_empty;

endmodule
