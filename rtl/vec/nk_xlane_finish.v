// ============================================================================
// nk_xlane_finish.v : cross-lane results, lane writes and completion
// ============================================================================

module nk_xlane_finish (
    clk_i,
    rst_ni,
    lane_map_i,
    x1_valid_i,
    x1_last_i,
    x1_uop_i,
    x1_linear_i,
    x1_old_i,
    x1_enable_i,
    x1_count_i,
    x1_slots_i,
    any_found_i,
    first_elem_i,
    x2_take_o,
    reducing_o,
    red_data_i,
    red_ready_o,
    xw_valid_o,
    xw_ready_i,
    xw_addr_o,
    xw_data_o,
    xw_done_i,
    xl_done_o,
    xl_done_tag_o,
    xl_done_data_o,
    idle_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lane_fn.vh"

  localparam SLOTS = NK_LANE_SLOTS;
  localparam AW = NK_VRF_ADDR_W;
  localparam VA = NK_LN_ADDR_W;
  localparam IW = NK_LANE_IDX_W;
  localparam DONE_DEPTH = 4;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_LN_MAP_W-1:0] lane_map_i;
  input wire x1_valid_i;
  input wire x1_last_i;
  input wire [NK_XL_UOP_W-1:0] x1_uop_i;
  input wire [255:0] x1_linear_i;
  input wire [NK_LANES*NK_LANE_W-1:0] x1_old_i;
  input wire [NK_LANES*8-1:0] x1_enable_i;
  input wire [NK_LANES*8-1:0] x1_count_i;
  input wire [SLOTS-1:0] x1_slots_i;
  input wire any_found_i;
  input wire [8:0] first_elem_i;
  output wire x2_take_o;
  output wire reducing_o;
  input wire [SLOTS*NK_LANE_W-1:0] red_data_i;
  output wire [SLOTS-1:0] red_ready_o;
  output wire [SLOTS-1:0] xw_valid_o;
  input wire [SLOTS-1:0] xw_ready_i;
  output wire [SLOTS*VA-1:0] xw_addr_o;
  output wire [SLOTS*NK_LANE_W-1:0] xw_data_o;
  input wire [SLOTS-1:0] xw_done_i;
  output wire xl_done_o;
  output wire [NK_LN_TAG_W-1:0] xl_done_tag_o;
  output wire [63:0] xl_done_data_o;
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

  // ==========================================================================
  // X2: finish, merge and hand words to the write stage
  // ==========================================================================

  wire [NK_XL_OP_W-1:0] y_op = x1_uop_i[NK_XL_U_OP+:NK_XL_OP_W];
  wire [NK_SEW_W-1:0] y_sew = x1_uop_i[NK_XL_U_SEW+:NK_SEW_W];
  wire [NK_SEW_W-1:0] y_sew_to = x1_uop_i[NK_XL_U_SEW_TO+:NK_SEW_W];
  wire [AW-1:0] y_vd = x1_uop_i[NK_XL_U_VD+:AW];
  wire y_scratch = x1_uop_i[NK_XL_U_SCR];
  wire y_red = (y_op >= NK_XL_REDSUM) && (y_op <= NK_XL_REDMAX);
  wire y_msf = (y_op == NK_XL_MSBF) || (y_op == NK_XL_MSIF) || (y_op == NK_XL_MSOF);

  reg [2:0] y_step_q;
  reg [63:0] reduction_q;
  reg [9:0] iota_base_q;
  wire write_free;
  wire cq_room;
  integer lane;
  integer slot_i;
  integer j;
  integer span;

  assign reducing_o = x1_valid_i && y_red;

  // ---------------------------------------------------------------- reduction: lanes in turn, then folds
  // The lane partials are taken one per step straight from the lanes, which
  // hold them until the reduction is taken. Every combine step is
  // commutative, so the order of the lanes does not matter.
  reg [63:0] fold_a;
  reg [63:0] fold_b;
  wire [63:0] fold_res;
  reg [2:0] folds;
  reg [IW-1:0] partial_slot;

  always @* begin
    case (y_sew)
      NK_SEW_8:  folds = 3'd3;
      NK_SEW_16: folds = 3'd2;
      NK_SEW_32: folds = 3'd1;
      default:   folds = 3'd0;
    endcase
    case (y_step_q)
      3'd0:    partial_slot = lane_map_i[1*IW+:IW];
      3'd1:    partial_slot = lane_map_i[2*IW+:IW];
      default: partial_slot = lane_map_i[3*IW+:IW];
    endcase
    fold_a = (y_step_q == 3'd0) ? red_data_i[lane_map_i[0+:IW]*NK_LANE_W+:NK_LANE_W] : reduction_q;
    if (y_step_q <= 3'd2) begin
      fold_b = red_data_i[partial_slot*NK_LANE_W+:NK_LANE_W];
    end else begin
      fold_b = reduction_q >> (7'd64 >> (y_step_q - 3'd2));
    end
  end

  nk_xlane_redop u_fold (
      .op_i (y_op[2:0]),
      .sew_i(y_sew),
      .a_i  (fold_a),
      .b_i  (fold_b),
      .res_o(fold_res)
  );

  // ---------------------------------------------------------------- viota: prefix count in element order
  // Group g holds elements 4g to 4g + 3, one per lane. Group sums are
  // prefixed in log2(8) steps, then each element adds the lanes before it.
  function automatic [2:0] popcount4;
    input [3:0] bits;
    begin
      popcount4 = {2'd0, bits[0]} + {2'd0, bits[1]} + {2'd0, bits[2]} + {2'd0, bits[3]};
    end
  endfunction

  wire [31:0] iota_bits = x1_linear_i[31:0];
  reg [5:0] group_prefix[0:7];
  reg [9:0] group_base[0:7];
  reg [5:0] iota_total;
  reg [9:0] iota_value[0:31];
  reg [9:0] iota_base;

  always @* begin
    iota_base = x1_uop_i[NK_XL_U_FIRST] ? 10'd0 : iota_base_q;
    for (j = 0; j < 8; j = j + 1) begin
      group_prefix[j] = (j == 0) ? 6'd0 : {3'd0, popcount4(iota_bits[4*j-4+:4])};
    end
    for (span = 1; span < 8; span = span << 1) begin
      for (j = 7; j >= 0; j = j - 1) begin
        if (j >= span) begin
          group_prefix[j] = group_prefix[j] + group_prefix[j-span];
        end
      end
    end
    iota_total = group_prefix[7] + {3'd0, popcount4(iota_bits[31:28])};
    for (j = 0; j < 8; j = j + 1) begin
      group_base[j] = iota_base + {4'd0, group_prefix[j]};
    end
    for (j = 0; j < 32; j = j + 1) begin
      iota_value[j] = group_base[j>>2] +
          {7'd0, popcount4(iota_bits[4*(j>>2)+:4] & ~(4'hf << (j & 3)))};
    end
  end

  // ---------------------------------------------------------------- words per operation
  reg [NK_LANES*NK_LANE_W-1:0] y_words;
  reg [NK_LANES*NK_LANE_W-1:0] spread;
  reg [                  63:0] y_data;
  reg                          y_finish;
  reg                          y_write;
  reg [                  10:0] lane_sum;
  reg [                  63:0] keep;

  always @* begin
    y_words  = {NK_LANES * NK_LANE_W{1'b0}};
    y_data   = 64'd0;
    y_finish = 1'b1;
    y_write  = 1'b1;
    lane_sum = 11'd0;
    keep     = 64'd0;
    spread   = delinearize(x1_linear_i, (y_op == NK_XL_RESHUF) ? y_sew_to : y_sew);
    case (y_op)
      NK_XL_SLIDE: begin
        for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
          keep = slot_bits(x1_enable_i[lane*8+:8], y_sew);
          y_words[lane*NK_LANE_W+:NK_LANE_W] = (spread[lane*NK_LANE_W+:NK_LANE_W] & keep) |
              (x1_old_i[lane*NK_LANE_W+:NK_LANE_W] & ~keep);
        end
      end
      NK_XL_RESHUF: begin
        y_words = x1_uop_i[NK_XL_U_MASK_TO] ? delinearize_mask(x1_linear_i) : spread;
      end
      NK_XL_MVXS: begin
        y_write = 1'b0;
        case (y_sew)
          NK_SEW_8:  y_data = {{56{x1_linear_i[7]}}, x1_linear_i[7:0]};
          NK_SEW_16: y_data = {{48{x1_linear_i[15]}}, x1_linear_i[15:0]};
          NK_SEW_32: y_data = {{32{x1_linear_i[31]}}, x1_linear_i[31:0]};
          default:   y_data = x1_linear_i[63:0];
        endcase
      end
      NK_XL_CPOP: begin
        y_write = 1'b0;
        for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
          lane_sum = lane_sum + {3'd0, x1_count_i[lane*8+:8]};
        end
        y_data = {53'd0, lane_sum};
      end
      NK_XL_FIRST: begin
        y_write = 1'b0;
        y_data  = any_found_i ? {55'd0, first_elem_i} : {64{1'b1}};
      end
      NK_XL_MSBF, NK_XL_MSIF, NK_XL_MSOF: y_words = x1_linear_i;
      NK_XL_IOTA: begin
        for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
          for (j = 0; j < 8; j = j + 1) begin
            case (y_sew)
              NK_SEW_8: y_words[lane*NK_LANE_W+8*j+:8] = iota_value[4*j+lane][7:0];
              NK_SEW_16: if (j < 4) y_words[lane*NK_LANE_W+16*j+:16] = {6'd0, iota_value[4*j+lane]};
              NK_SEW_32:
              if (j < 2) y_words[lane*NK_LANE_W+32*j+:32] = {22'd0, iota_value[4*j+lane]};
              default: if (j < 1) y_words[lane*NK_LANE_W+:64] = {54'd0, iota_value[4*j+lane]};
            endcase
          end
          keep = slot_bits(x1_enable_i[lane*8+:8], y_sew);
          y_words[lane*NK_LANE_W+:NK_LANE_W] = (y_words[lane*NK_LANE_W+:NK_LANE_W] & keep) |
              (x1_old_i[lane*NK_LANE_W+:NK_LANE_W] & ~keep);
        end
      end
      NK_XL_COPY: y_words[0+:NK_LANE_W] = x1_linear_i[63:0];
      default: begin
        // Reduction: combine the four lanes, fold until slot 0 holds the
        // result, then merge it into lane 0.
        y_finish = (y_step_q == folds + 3'd2);
        keep = slot_bits(8'h01, y_sew);
        y_words[0+:NK_LANE_W] = (fold_res & keep) | (x1_old_i[0+:NK_LANE_W] & ~keep);
      end
    endcase
  end

  // X2 takes one cycle per step and waits for a free write stage when it writes.
  wire y_step_write = y_write && (!y_red || y_finish);
  wire y_complete = y_finish && x1_last_i;
  wire y_go = x1_valid_i && (!y_step_write || write_free) && (!y_complete || cq_room);

  assign x2_take_o   = y_go && y_finish;
  assign red_ready_o = {SLOTS{x2_take_o && y_red}} & x1_slots_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_step_q    <= 3'd0;
      iota_base_q <= 10'd0;
    end else if (y_go) begin
      y_step_q <= y_finish ? 3'd0 : y_step_q + 3'd1;
      if (y_op == NK_XL_IOTA) begin
        iota_base_q <= iota_base + {4'd0, iota_total};
      end
    end
  end

  wire clk_acc;

  nk_clk_gate u_acc_gate (
      .clk_i(clk_i),
      .en_i (y_go && y_red),
      .clk_o(clk_acc)
  );

  always @(posedge clk_acc) begin
    reduction_q <= fold_res;
  end

  // ==========================================================================
  // Write stage and completion
  // ==========================================================================

  reg  [          SLOTS-1:0] write_pending_q;
  reg  [       SLOTS*VA-1:0] write_addr_q;
  reg  [SLOTS*NK_LANE_W-1:0] write_data_q;
  wire [          SLOTS-1:0] write_left = write_pending_q & ~xw_ready_i;
  reg  [          SLOTS-1:0] y_slots;
  reg  [             IW-1:0] y_slot;
  reg  [        SLOTS*2-1:0] y_need;

  assign write_free = (write_left == {SLOTS{1'b0}});

  always @* begin
    y_slots = {SLOTS{1'b0}};
    y_need  = {(SLOTS * 2) {1'b0}};
    if (y_op == NK_XL_COPY) begin
      y_slot = x1_uop_i[NK_XL_U_SCALAR+4+:IW];
      y_slots[y_slot] = 1'b1;
    end else if (y_red) begin
      y_slot = lane_map_i[0+:IW];
      y_slots[y_slot] = 1'b1;
    end else begin
      y_slot  = 3'd0;
      y_slots = x1_slots_i;
    end
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      if (y_write && y_slots[slot_i]) begin
        y_need[slot_i*2+:2] = y_msf ? 2'd2 : 2'd1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pending_q <= {SLOTS{1'b0}};
    end else if (y_go && y_step_write) begin
      write_pending_q <= y_slots;
    end else begin
      write_pending_q <= write_left;
    end
  end

  wire clk_write;

  nk_clk_gate u_write_gate (
      .clk_i(clk_i),
      .en_i (y_go && y_step_write),
      .clk_o(clk_write)
  );

  always @(posedge clk_write) begin
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      write_addr_q[slot_i*VA+:VA] <= y_msf ? {1'b0, y_vd[AW-1:1], x1_last_i} :
          y_scratch ? {1'b1, {(AW - 1) {1'b0}}, y_vd[0]} : {1'b0, y_vd};
      write_data_q[slot_i*NK_LANE_W+:NK_LANE_W] <= {NK_LANE_W{1'b0}};
    end
    if ((y_op == NK_XL_COPY) || y_red) begin
      write_data_q[y_slot*NK_LANE_W+:NK_LANE_W] <= y_words[0+:NK_LANE_W];
    end else begin
      for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
        write_data_q[lane_map_i[lane*IW+:IW]*NK_LANE_W+:NK_LANE_W] <=
            y_words[lane*NK_LANE_W+:NK_LANE_W];
      end
    end
  end

  assign xw_valid_o = write_pending_q;
  assign xw_addr_o  = write_addr_q;
  assign xw_data_o  = write_data_q;

  // ---------------------------------------------------------------- completion queue
  localparam CQ_W = NK_LN_TAG_W + 64 + SLOTS * 2;

  wire [   CQ_W-1:0] cq_head;
  wire               cq_full;
  wire               cq_empty;
  reg  [SLOTS*4-1:0] done_count_q;
  reg  [SLOTS*4-1:0] done_count;
  reg                cq_ok;
  wire               cq_pop;

  assign cq_room = !cq_full;

  nk_lane_fifo #(
      .WIDTH(CQ_W),
      .DEPTH(DONE_DEPTH)
  ) u_cq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (x2_take_o && x1_last_i),
      .push_data_i({y_need, y_data, x1_uop_i[NK_XL_U_TAG+:NK_LN_TAG_W]}),
      .pop_i      (cq_pop),
      .head_o     (cq_head),
      .full_o     (cq_full),
      .empty_o    (cq_empty)
  );

  always @* begin
    cq_ok = !cq_empty;
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      done_count[slot_i*4+:4] = done_count_q[slot_i*4+:4] + {3'd0, xw_done_i[slot_i]};
      if (done_count[slot_i*4+:4] < {2'b0, cq_head[NK_LN_TAG_W+64+2*slot_i+:2]}) begin
        cq_ok = 1'b0;
      end
    end
  end

  assign cq_pop = cq_ok;

  reg [SLOTS*4-1:0] done_count_next;

  always @* begin
    for (slot_i = 0; slot_i < SLOTS; slot_i = slot_i + 1) begin
      done_count_next[slot_i*4+:4] = done_count[slot_i*4+:4] -
          (cq_pop ? {2'b0, cq_head[NK_LN_TAG_W+64+2*slot_i+:2]} : 4'd0);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= {(SLOTS * 4) {1'b0}};
    end else begin
      done_count_q <= done_count_next;
    end
  end

  assign xl_done_o      = cq_pop;
  assign xl_done_tag_o  = cq_head[0+:NK_LN_TAG_W];
  assign xl_done_data_o = cq_head[NK_LN_TAG_W+:64];

  assign idle_o         = !x1_valid_i && (write_pending_q == {SLOTS{1'b0}}) && cq_empty;

endmodule
