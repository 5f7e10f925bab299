// ============================================================================
// nk_lane_alu.v : 64-bit SIMD integer and fixed-point ALU
// ============================================================================

module nk_lane_alu (
    clk_i,
    rst_ni,
    test_i,
    fire_i,
    entry_i,
    a_i,
    b_i,
    c_i,
    lane_idx_i,
    busy_o,
    inflight_o,
    red_block_o,
    wq_push_o,
    wq_we_o,
    wq_addr_o,
    wq_data_o,
    wq_sat_o,
    red_valid_o,
    red_data_o,
    red_ready_i,
    idle_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lane_fn.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire test_i;
  input wire fire_i;
  input wire [NK_LN_AQ_W-1:0] entry_i;
  input wire [NK_LANE_W-1:0] a_i;
  input wire [NK_LANE_W-1:0] b_i;
  input wire [NK_LANE_W-1:0] c_i;
  input wire [1:0] lane_idx_i;
  output wire busy_o;
  output wire [2:0] inflight_o;
  output wire red_block_o;
  output wire wq_push_o;
  output wire wq_we_o;
  output wire [NK_VRF_ADDR_W-1:0] wq_addr_o;
  output wire [NK_LANE_W-1:0] wq_data_o;
  output wire wq_sat_o;
  output wire red_valid_o;
  output wire [NK_LANE_W-1:0] red_data_o;
  input wire red_ready_i;
  output wire idle_o;

  // Most significant bit of every element at width sew.
  function automatic [7:0] slot_sign;
    input [63:0] value;
    input [1:0] width;
    integer idx;
    begin
      slot_sign = 8'd0;
      for (idx = 0; idx < 8; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  slot_sign[idx] = value[8*idx+7];
          NK_SEW_16: if (idx < 4) slot_sign[idx] = value[16*idx+15];
          NK_SEW_32: if (idx < 2) slot_sign[idx] = value[32*idx+31];
          default:   if (idx < 1) slot_sign[idx] = value[63];
        endcase
      end
    end
  endfunction

  // ==========================================================================
  // E1: decode and operand preparation
  // ==========================================================================

  wire [NK_LN_OP_W-1:0] op = entry_i[NK_LN_A_OP+:NK_LN_OP_W];

  wire [NK_SEW_W-1:0] ew;
  wire [63:0] x_e1;
  wire [63:0] y_e1;
  wire swap_e1;
  wire invert_e1;
  wire [7:0] cin_e1;

  nk_lane_alu_prep u_prep (
      .entry_i   (entry_i),
      .a_i       (a_i),
      .b_i       (b_i),
      .lane_idx_i(lane_idx_i),
      .ew_o      (ew),
      .x_o       (x_e1),
      .y_o       (y_e1),
      .swap_o    (swap_e1),
      .invert_o  (invert_e1),
      .cin_o     (cin_e1)
  );

  // ---------------------------------------------------------------- E1 registers
  localparam E1_CTRL_W = NK_LN_OP_W + 3;
  localparam E1_DATA_W = 2 * NK_SEW_W + NK_VXRM_W + NK_VRF_ADDR_W + 6 + 3 * 64 + 2 + 3 * 8 + NK_LN_RANGE_W;

  wire                     e1_valid_q;
  wire [   NK_LN_OP_W-1:0] e1_op_q;
  wire                     e1_first_q;
  wire                     e1_last_q;
  wire                     e1_part_q;
  wire [     NK_SEW_W-1:0] e1_sew_q;
  wire [     NK_SEW_W-1:0] e1_ew_q;
  wire [    NK_VXRM_W-1:0] e1_vxrm_q;
  wire [NK_VRF_ADDR_W-1:0] e1_vd_q;
  wire [              5:0] e1_offset_q;
  wire [             63:0] e1_x_q;
  wire [             63:0] e1_y_q;
  wire                     e1_swap_q;
  wire                     e1_invert_q;
  wire [              7:0] e1_cin_q;
  wire [             63:0] e1_old_q;
  wire [              7:0] e1_en_q;
  wire [              7:0] e1_v0_q;
  wire [NK_LN_RANGE_W-1:0] e1_range_q;

  nk_lane_stage #(
      .CTRL_W(E1_CTRL_W),
      .DATA_W(E1_DATA_W)
  ) u_e1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(fire_i),
      .ctrl_i({op, entry_i[NK_LN_A_FIRST], entry_i[NK_LN_A_LAST], entry_i[NK_LN_A_PART]}),
      .data_i({
        entry_i[NK_LN_A_SEW+:NK_SEW_W],
        ew,
        entry_i[NK_LN_A_VXRM+:NK_VXRM_W],
        entry_i[NK_LN_A_VD+:NK_VRF_ADDR_W],
        entry_i[NK_LN_A_MIDX+:6],
        x_e1,
        y_e1,
        swap_e1,
        invert_e1,
        cin_e1,
        c_i,
        entry_i[NK_LN_A_EN+:8],
        entry_i[NK_LN_A_V0+:8],
        entry_i[NK_LN_A_RANGE+:NK_LN_RANGE_W]
      }),
      .valid_o(e1_valid_q),
      .ctrl_o({e1_op_q, e1_first_q, e1_last_q, e1_part_q}),
      .data_o({
        e1_sew_q,
        e1_ew_q,
        e1_vxrm_q,
        e1_vd_q,
        e1_offset_q,
        e1_x_q,
        e1_y_q,
        e1_swap_q,
        e1_invert_q,
        e1_cin_q,
        e1_old_q,
        e1_en_q,
        e1_v0_q,
        e1_range_q
      })
  );

  // ==========================================================================
  // E2: add, shift, logic and the reduction accumulator
  // ==========================================================================

  wire e1_div = (e1_op_q >= NK_ALU_DIVU) && (e1_op_q <= NK_ALU_REM);
  wire e1_red = (e1_op_q >= NK_ALU_REDSUM) && (e1_op_q <= NK_ALU_WREDSUM);
  wire e2_enter = e1_valid_q && !e1_div;

  // ---------------------------------------------------------------- adder operands
  wire [63:0] e1_p = e1_swap_q ? e1_y_q : e1_x_q;
  wire [63:0] e1_q = (e1_swap_q ? e1_x_q : e1_y_q) ^ {64{e1_swap_q || e1_invert_q}};

  reg [63:0] reduction_q;
  wire [63:0] red_base = e1_first_q ? e1_y_q : reduction_q;

  wire [63:0] add_q_in = !e1_red ? e1_q :
      ((e1_op_q == NK_ALU_REDSUM) || (e1_op_q == NK_ALU_WREDSUMU) ||
       (e1_op_q == NK_ALU_WREDSUM)) ? red_base : ~red_base;
  wire [ 7:0] add_cin_in = !e1_red ? e1_cin_q :
      ((e1_op_q >= NK_ALU_REDMINU) && (e1_op_q <= NK_ALU_REDMAX)) ? 8'hff : 8'h00;
  wire [63:0] sum_e2;
  wire [7:0] cout_e2;

  nk_lane_add u_add (
      .ew_i  (e1_ew_q),
      .a_i   (e1_p),
      .b_i   (add_q_in),
      .cin_i (add_cin_in),
      .sum_o (sum_e2),
      .cout_o(cout_e2)
  );

  // ---------------------------------------------------------------- shifter
  wire e1_shift_arith = (e1_op_q == NK_ALU_SRA) || (e1_op_q == NK_ALU_SSRA) ||
      (e1_op_q == NK_ALU_NSRA) || (e1_op_q == NK_ALU_NCLIP);
  wire e1_shift_round = (e1_op_q == NK_ALU_SSRL) || (e1_op_q == NK_ALU_SSRA) ||
      (e1_op_q == NK_ALU_NCLIPU) || (e1_op_q == NK_ALU_NCLIP);
  wire [63:0] shift_e2;
  wire [7:0] rnd_e2;

  nk_lane_shift u_shift (
      .ew_i    (e1_ew_q),
      .x_i     (e1_x_q),
      .amount_i(e1_y_q),
      .vxrm_i  (e1_vxrm_q),
      .left_i  (e1_op_q == NK_ALU_SLL),
      .arith_i (e1_shift_arith),
      .round_i (e1_shift_round),
      .word_o  (shift_e2),
      .rnd_o   (rnd_e2)
  );

  integer k;

  // ---------------------------------------------------------------- logic, shifts and equality
  // Logic and shift results share one register, because no operation needs both.
  reg [63:0] word_e2;
  reg [7:0] eq_e2;
  reg [7:0] byte_eq;

  always @* begin
    case (e1_op_q)
      NK_ALU_AND, NK_ALU_MAND: word_e2 = e1_x_q & e1_y_q;
      NK_ALU_OR, NK_ALU_MOR:   word_e2 = e1_x_q | e1_y_q;
      NK_ALU_XOR, NK_ALU_MXOR: word_e2 = e1_x_q ^ e1_y_q;
      NK_ALU_MNAND:            word_e2 = ~(e1_x_q & e1_y_q);
      NK_ALU_MANDN:            word_e2 = e1_x_q & ~e1_y_q;
      NK_ALU_MNOR:             word_e2 = ~(e1_x_q | e1_y_q);
      NK_ALU_MORN:             word_e2 = e1_x_q | ~e1_y_q;
      NK_ALU_MXNOR:            word_e2 = ~(e1_x_q ^ e1_y_q);
      default:                 word_e2 = shift_e2;
    endcase

    for (k = 0; k < 8; k = k + 1) begin
      byte_eq[k] = (e1_x_q[8*k+:8] == e1_y_q[8*k+:8]);
    end
    eq_e2 = 8'd0;
    case (e1_ew_q)
      NK_SEW_8:  eq_e2 = byte_eq;
      NK_SEW_16: eq_e2 = {4'd0, &byte_eq[7:6], &byte_eq[5:4], &byte_eq[3:2], &byte_eq[1:0]};
      NK_SEW_32: eq_e2 = {6'd0, &byte_eq[7:4], &byte_eq[3:0]};
      default:   eq_e2 = {7'd0, &byte_eq};
    endcase
  end

  // ---------------------------------------------------------------- reduction step
  // The accumulator feeds back within this stage, so back-to-back reduction
  // words need no forwarding.
  wire [ 7:0] red_sign_x = slot_sign(e1_p, e1_ew_q);
  wire [ 7:0] red_sign_acc = slot_sign(red_base, e1_ew_q);
  wire [ 7:0] red_sign_diff = slot_sign(sum_e2, e1_ew_q);
  reg  [ 7:0] red_x_less;
  reg  [63:0] red_next;

  always @* begin
    for (k = 0; k < 8; k = k + 1) begin
      if ((e1_op_q == NK_ALU_REDMIN) || (e1_op_q == NK_ALU_REDMAX)) begin
        red_x_less[k] = (red_sign_x[k] != red_sign_acc[k]) ? red_sign_x[k] : red_sign_diff[k];
      end else begin
        red_x_less[k] = !cout_e2[k];
      end
    end
    case (e1_op_q)
      NK_ALU_REDAND: red_next = e1_p & red_base;
      NK_ALU_REDOR: red_next = e1_p | red_base;
      NK_ALU_REDXOR: red_next = e1_p ^ red_base;
      NK_ALU_REDMINU, NK_ALU_REDMIN: begin
        red_next = (e1_p & slot_bits(red_x_less, e1_ew_q)) |
            (red_base & ~slot_bits(red_x_less, e1_ew_q));
      end
      NK_ALU_REDMAXU, NK_ALU_REDMAX: begin
        red_next = (red_base & slot_bits(red_x_less, e1_ew_q)) |
            (e1_p & ~slot_bits(red_x_less, e1_ew_q));
      end
      default: red_next = sum_e2;
    endcase
  end

  reg        red_valid_q;
  reg [63:0] partial_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      red_valid_q <= 1'b0;
    end else begin
      if (e2_enter && e1_red && e1_last_q) begin
        red_valid_q <= 1'b1;
      end else if (red_ready_i) begin
        red_valid_q <= 1'b0;
      end
    end
  end

  wire clk_acc;
  wire clk_partial;

  nk_clk_gate u_acc_gate (
      .clk_i(clk_i),
      .en_i (e2_enter && e1_red),
      .clk_o(clk_acc)
  );

  nk_clk_gate u_partial_gate (
      .clk_i(clk_i),
      .en_i (e2_enter && e1_red && e1_last_q),
      .clk_o(clk_partial)
  );

  always @(posedge clk_acc) begin
    reduction_q <= red_next;
  end

  always @(posedge clk_partial) begin
    partial_q <= red_next;
  end

  assign red_valid_o = red_valid_q;
  assign red_data_o  = partial_q;

  // A reduction may end only when the previous partial result has been taken.
  assign red_block_o = red_valid_q || (e1_valid_q && e1_red && e1_last_q);

  // ---------------------------------------------------------------- E2 registers
  localparam E2_CTRL_W = NK_LN_OP_W + 3;
  localparam E2_DATA_W = 2 * NK_SEW_W + NK_VXRM_W + NK_VRF_ADDR_W + 6 + 5 * 64 + 5 * 8 + NK_LN_RANGE_W;

  wire                     e2_valid_q;
  wire [   NK_LN_OP_W-1:0] e2_op_q;
  wire                     e2_first_q;
  wire                     e2_last_q;
  wire                     e2_part_q;
  wire [     NK_SEW_W-1:0] e2_sew_q;
  wire [     NK_SEW_W-1:0] e2_ew_q;
  wire [    NK_VXRM_W-1:0] e2_vxrm_q;
  wire [NK_VRF_ADDR_W-1:0] e2_vd_q;
  wire [              5:0] e2_offset_q;
  wire [             63:0] e2_x_q;
  wire [             63:0] e2_y_q;
  wire [             63:0] e2_sum_q;
  wire [              7:0] e2_cout_q;
  wire [             63:0] e2_word_q;
  wire [              7:0] e2_rnd_q;
  wire [              7:0] e2_eq_q;
  wire [             63:0] e2_old_q;
  wire [              7:0] e2_en_q;
  wire [              7:0] e2_v0_q;
  wire [NK_LN_RANGE_W-1:0] e2_range_q;

  nk_lane_stage #(
      .CTRL_W(E2_CTRL_W),
      .DATA_W(E2_DATA_W)
  ) u_e2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(e2_enter),
      .ctrl_i({e1_op_q, e1_first_q, e1_last_q, e1_part_q}),
      .data_i({
        e1_sew_q,
        e1_ew_q,
        e1_vxrm_q,
        e1_vd_q,
        e1_offset_q,
        e1_x_q,
        e1_y_q,
        sum_e2,
        cout_e2,
        word_e2,
        rnd_e2,
        eq_e2,
        e1_old_q,
        e1_en_q,
        e1_v0_q,
        e1_range_q
      }),
      .valid_o(e2_valid_q),
      .ctrl_o({e2_op_q, e2_first_q, e2_last_q, e2_part_q}),
      .data_o({
        e2_sew_q,
        e2_ew_q,
        e2_vxrm_q,
        e2_vd_q,
        e2_offset_q,
        e2_x_q,
        e2_y_q,
        e2_sum_q,
        e2_cout_q,
        e2_word_q,
        e2_rnd_q,
        e2_eq_q,
        e2_old_q,
        e2_en_q,
        e2_v0_q,
        e2_range_q
      })
  );

  // ==========================================================================
  // Divider
  // ==========================================================================

  wire                     div_busy;
  wire                     div_done;
  wire [             63:0] div_word;
  wire [NK_VRF_ADDR_W-1:0] div_vd;

  nk_lane_div u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (e1_valid_q && e1_div),
      .op_i      (e1_op_q),
      .sew_i     (e1_sew_q),
      .dividend_i(e1_x_q),
      .divisor_i (e1_y_q),
      .old_i     (e1_old_q),
      .keep_i    (slot_bits(e1_en_q & slot_valid(e1_sew_q), e1_sew_q)),
      .vd_i      (e1_vd_q),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .word_o    (div_word),
      .vd_o      (div_vd)
  );

  // ==========================================================================
  // E3 and E4
  // ==========================================================================

  wire e3_valid;

  nk_lane_alu_result u_result (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_i     (test_i),
      .e2_valid_i (e2_valid_q),
      .e2_op_i    (e2_op_q),
      .e2_sew_i   (e2_sew_q),
      .e2_ew_i    (e2_ew_q),
      .e2_vxrm_i  (e2_vxrm_q),
      .e2_vd_i    (e2_vd_q),
      .e2_first_i (e2_first_q),
      .e2_last_i  (e2_last_q),
      .e2_part_i  (e2_part_q),
      .e2_offset_i(e2_offset_q),
      .e2_x_i     (e2_x_q),
      .e2_y_i     (e2_y_q),
      .e2_sum_i   (e2_sum_q),
      .e2_cout_i  (e2_cout_q),
      .e2_word_i  (e2_word_q),
      .e2_rnd_i   (e2_rnd_q),
      .e2_eq_i    (e2_eq_q),
      .e2_old_i   (e2_old_q),
      .e2_en_i    (e2_en_q),
      .e2_v0_i    (e2_v0_q),
      .e2_range_i (e2_range_q),
      .div_done_i (div_done),
      .div_word_i (div_word),
      .div_vd_i   (div_vd),
      .e3_valid_o (e3_valid),
      .wq_push_o  (wq_push_o),
      .wq_we_o    (wq_we_o),
      .wq_addr_o  (wq_addr_o),
      .wq_data_o  (wq_data_o),
      .wq_sat_o   (wq_sat_o)
  );

  // ---------------------------------------------------------------- status
  assign busy_o = div_busy || (e1_valid_q && e1_div);
  assign inflight_o = {2'd0, e1_valid_q} + {2'd0, e2_valid_q} + {2'd0, e3_valid} + {2'd0, div_busy};
  assign idle_o = !e1_valid_q && !e2_valid_q && !e3_valid && !div_busy;

endmodule
