// ============================================================================
// nk_lane_alu.v : 64-bit SIMD integer and fixed-point ALU
// ============================================================================

module nk_lane_alu (
    clk_i,
    rst_ni,
    fire_i,
    uop_i,
    a_i,
    b_i,
    c_i,
    lane_idx_i,
    v0_i,
    busy_o,
    inflight_o,
    red_block_o,
    wq_push_o,
    wq_we_o,
    wq_addr_o,
    wq_data_o,
    wq_tag_o,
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
  input wire fire_i;
  input wire [NK_LN_UOP_W-1:0] uop_i;
  input wire [NK_LANE_W-1:0] a_i;
  input wire [NK_LANE_W-1:0] b_i;
  input wire [NK_LANE_W-1:0] c_i;
  input wire [1:0] lane_idx_i;
  input wire [NK_LN_MASK_BITS-1:0] v0_i;
  output wire busy_o;
  output wire [2:0] inflight_o;
  output wire red_block_o;
  output reg wq_push_o;
  output reg wq_we_o;
  output reg [NK_VRF_ADDR_W-1:0] wq_addr_o;
  output reg [NK_LANE_W-1:0] wq_data_o;
  output reg [NK_LN_TAG_W-1:0] wq_tag_o;
  output reg wq_sat_o;
  output wire red_valid_o;
  output wire [NK_LANE_W-1:0] red_data_o;
  input wire red_ready_i;
  output wire idle_o;

  // ==========================================================================
  // Element helpers
  // ==========================================================================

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
  // E1: decode, operand preparation and element enables
  // ==========================================================================

  wire [NK_LN_OP_W-1:0] op = uop_i[NK_LN_U_OP+:NK_LN_OP_W];
  wire [NK_SEW_W-1:0] sew = uop_i[NK_LN_U_SEW+:NK_SEW_W];
  wire first = uop_i[NK_LN_U_FIRST];

  wire [NK_SEW_W-1:0] ew;
  wire [63:0] x_e1;
  wire [63:0] y_e1;
  wire [63:0] p_e1;
  wire [63:0] q_e1;
  wire [7:0] cin_e1;
  wire [63:0] en_e1;
  wire [7:0] v0_window;

  nk_lane_alu_prep u_prep (
      .uop_i      (uop_i),
      .a_i        (a_i),
      .b_i        (b_i),
      .lane_idx_i (lane_idx_i),
      .v0_i       (v0_i),
      .ew_o       (ew),
      .x_o        (x_e1),
      .y_o        (y_e1),
      .p_o        (p_e1),
      .q_o        (q_e1),
      .cin_o      (cin_e1),
      .en_o       (en_e1),
      .v0_window_o(v0_window)
  );

  // ---------------------------------------------------------------- E1 registers
  reg                     e1_valid_q;
  reg [   NK_LN_OP_W-1:0] e1_op_q;
  reg [     NK_SEW_W-1:0] e1_sew_q;
  reg [     NK_SEW_W-1:0] e1_ew_q;
  reg [    NK_VXRM_W-1:0] e1_vxrm_q;
  reg [  NK_LN_TAG_W-1:0] e1_tag_q;
  reg [NK_VRF_ADDR_W-1:0] e1_vd_q;
  reg                     e1_first_q;
  reg                     e1_last_q;
  reg                     e1_part_q;
  reg [              5:0] e1_off_q;
  reg [             63:0] e1_x_q;
  reg [             63:0] e1_y_q;
  reg [             63:0] e1_p_q;
  reg [             63:0] e1_q_q;
  reg [              7:0] e1_cin_q;
  reg [             63:0] e1_c_q;
  reg [             63:0] e1_en_q;
  reg [              7:0] e1_v0_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e1_valid_q <= 1'b0;
      e1_op_q    <= {NK_LN_OP_W{1'b0}};
      e1_first_q <= 1'b0;
      e1_last_q  <= 1'b0;
    end else begin
      e1_valid_q <= fire_i;
      if (fire_i) begin
        e1_op_q    <= op;
        e1_first_q <= first;
        e1_last_q  <= uop_i[NK_LN_U_LAST];
      end
    end
  end

  always @(posedge clk_i) begin
    if (fire_i) begin
      e1_sew_q  <= sew;
      e1_ew_q   <= ew;
      e1_vxrm_q <= uop_i[NK_LN_U_VXRM+:NK_VXRM_W];
      e1_tag_q  <= uop_i[NK_LN_U_TAG+:NK_LN_TAG_W];
      e1_vd_q   <= uop_i[NK_LN_U_VD+:NK_VRF_ADDR_W];
      e1_part_q <= uop_i[NK_LN_U_PART];
      e1_off_q  <= uop_i[NK_LN_U_MIDX+:6];
      e1_x_q    <= x_e1;
      e1_y_q    <= y_e1;
      e1_p_q    <= p_e1;
      e1_q_q    <= q_e1;
      e1_cin_q  <= cin_e1;
      e1_c_q    <= c_i;
      e1_en_q   <= en_e1;
      e1_v0_q   <= v0_window;
    end
  end

  // ==========================================================================
  // E2: add, shift, logic and the reduction accumulator
  // ==========================================================================

  wire e1_div = (e1_op_q >= NK_ALU_DIVU) && (e1_op_q <= NK_ALU_REM);
  wire e1_red = (e1_op_q >= NK_ALU_REDSUM) && (e1_op_q <= NK_ALU_WREDSUM);
  wire e2_enter = e1_valid_q && !e1_div;

  reg [63:0] red_acc_q;
  wire [63:0] red_base = e1_first_q ? e1_y_q : red_acc_q;

  wire [63:0] add_q_in = !e1_red ? e1_q_q :
      ((e1_op_q == NK_ALU_REDSUM) || (e1_op_q == NK_ALU_WREDSUMU) ||
       (e1_op_q == NK_ALU_WREDSUM)) ? red_base : ~red_base;
  wire [ 7:0] add_cin_in = !e1_red ? e1_cin_q :
      ((e1_op_q >= NK_ALU_REDMINU) && (e1_op_q <= NK_ALU_REDMAX)) ? 8'hff : 8'h00;
  wire [63:0] sum_e2;
  wire [7:0] cout_e2;

  nk_lane_add u_add (
      .ew_i  (e1_ew_q),
      .a_i   (e1_p_q),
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
  wire [63:0] shr_e2;
  wire [63:0] shl_e2;
  wire [7:0] rnd_e2;

  nk_lane_shift u_shift (
      .ew_i    (e1_ew_q),
      .x_i     (e1_x_q),
      .amount_i(e1_y_q),
      .vxrm_i  (e1_vxrm_q),
      .arith_i (e1_shift_arith),
      .round_i (e1_shift_round),
      .shr_o   (shr_e2),
      .shl_o   (shl_e2),
      .rnd_o   (rnd_e2)
  );

  integer k;

  // ---------------------------------------------------------------- logic and equality
  reg [63:0] logic_e2;
  reg [7:0] eq_e2;
  reg [7:0] byte_eq;

  always @* begin
    case (e1_op_q)
      NK_ALU_AND, NK_ALU_MAND: logic_e2 = e1_x_q & e1_y_q;
      NK_ALU_OR, NK_ALU_MOR:   logic_e2 = e1_x_q | e1_y_q;
      NK_ALU_MNAND:            logic_e2 = ~(e1_x_q & e1_y_q);
      NK_ALU_MANDN:            logic_e2 = e1_x_q & ~e1_y_q;
      NK_ALU_MNOR:             logic_e2 = ~(e1_x_q | e1_y_q);
      NK_ALU_MORN:             logic_e2 = e1_x_q | ~e1_y_q;
      NK_ALU_MXNOR:            logic_e2 = ~(e1_x_q ^ e1_y_q);
      default:                 logic_e2 = e1_x_q ^ e1_y_q;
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
  wire [ 7:0] red_sign_x = slot_sign(e1_p_q, e1_ew_q);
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
      NK_ALU_REDAND: red_next = e1_p_q & red_base;
      NK_ALU_REDOR: red_next = e1_p_q | red_base;
      NK_ALU_REDXOR: red_next = e1_p_q ^ red_base;
      NK_ALU_REDMINU, NK_ALU_REDMIN: begin
        red_next = (e1_p_q & slot_bits(red_x_less, e1_ew_q)) |
            (red_base & ~slot_bits(red_x_less, e1_ew_q));
      end
      NK_ALU_REDMAXU, NK_ALU_REDMAX: begin
        red_next = (red_base & slot_bits(red_x_less, e1_ew_q)) |
            (e1_p_q & ~slot_bits(red_x_less, e1_ew_q));
      end
      default: red_next = sum_e2;
    endcase
  end

  reg        red_valid_q;
  reg [63:0] red_data_q;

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

  always @(posedge clk_i) begin
    if (e2_enter && e1_red) begin
      red_acc_q <= red_next;
    end
    if (e2_enter && e1_red && e1_last_q) begin
      red_data_q <= red_next;
    end
  end

  assign red_valid_o = red_valid_q;
  assign red_data_o  = red_data_q;

  // A reduction may end only when the previous partial result has been taken.
  assign red_block_o = red_valid_q || (e1_valid_q && e1_red && e1_last_q);

  // ---------------------------------------------------------------- E2 registers
  reg                     e2_valid_q;
  reg [   NK_LN_OP_W-1:0] e2_op_q;
  reg [     NK_SEW_W-1:0] e2_sew_q;
  reg [     NK_SEW_W-1:0] e2_ew_q;
  reg [    NK_VXRM_W-1:0] e2_vxrm_q;
  reg [  NK_LN_TAG_W-1:0] e2_tag_q;
  reg [NK_VRF_ADDR_W-1:0] e2_vd_q;
  reg                     e2_first_q;
  reg                     e2_last_q;
  reg                     e2_part_q;
  reg [              5:0] e2_off_q;
  reg [             63:0] e2_x_q;
  reg [             63:0] e2_y_q;
  reg [             63:0] e2_sum_q;
  reg [              7:0] e2_cout_q;
  reg [             63:0] e2_shr_q;
  reg [             63:0] e2_shl_q;
  reg [              7:0] e2_rnd_q;
  reg [             63:0] e2_logic_q;
  reg [              7:0] e2_eq_q;
  reg [             63:0] e2_c_q;
  reg [             63:0] e2_en_q;
  reg [              7:0] e2_v0_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q <= 1'b0;
      e2_op_q    <= {NK_LN_OP_W{1'b0}};
      e2_first_q <= 1'b0;
      e2_last_q  <= 1'b0;
      e2_part_q  <= 1'b0;
    end else begin
      e2_valid_q <= e2_enter;
      if (e2_enter) begin
        e2_op_q    <= e1_op_q;
        e2_first_q <= e1_first_q;
        e2_last_q  <= e1_last_q;
        e2_part_q  <= e1_part_q;
      end
    end
  end

  always @(posedge clk_i) begin
    if (e2_enter) begin
      e2_sew_q   <= e1_sew_q;
      e2_ew_q    <= e1_ew_q;
      e2_vxrm_q  <= e1_vxrm_q;
      e2_tag_q   <= e1_tag_q;
      e2_vd_q    <= e1_vd_q;
      e2_off_q   <= e1_off_q;
      e2_x_q     <= e1_x_q;
      e2_y_q     <= e1_y_q;
      e2_sum_q   <= sum_e2;
      e2_cout_q  <= cout_e2;
      e2_shr_q   <= shr_e2;
      e2_shl_q   <= shl_e2;
      e2_rnd_q   <= rnd_e2;
      e2_logic_q <= logic_e2;
      e2_eq_q    <= eq_e2;
      e2_c_q     <= e1_c_q;
      e2_en_q    <= e1_en_q;
      e2_v0_q    <= e1_v0_q;
    end
  end

  // ==========================================================================
  // E3: rounding add, compares and selection
  // ==========================================================================

  wire [ 7:0] sign_x = slot_sign(e2_x_q, e2_ew_q);
  wire [ 7:0] sign_y = slot_sign(e2_y_q, e2_ew_q);
  wire [ 7:0] sign_sum = slot_sign(e2_sum_q, e2_ew_q);
  wire        e2_sub = (e2_op_q == NK_ALU_ASUBU) || (e2_op_q == NK_ALU_ASUB);
  wire        e2_avg_signed = (e2_op_q == NK_ALU_AADD) || (e2_op_q == NK_ALU_ASUB);
  wire        e2_avg = (e2_op_q >= NK_ALU_AADDU) && (e2_op_q <= NK_ALU_ASUB);

  reg  [63:0] avg_half;
  reg  [ 7:0] avg_rnd;
  reg         avg_top;
  reg  [ 7:0] sum_lsb;
  reg  [ 7:0] sum_bit1;

  // Averaging keeps the carry as an extra top bit and halves the sum.
  always @* begin
    avg_half = e2_sum_q >> 1;
    sum_lsb  = 8'd0;
    sum_bit1 = 8'd0;
    for (k = 0; k < 8; k = k + 1) begin
      if (e2_avg_signed) begin
        avg_top = sign_x[k] ^ (sign_y[k] ^ e2_sub) ^ e2_cout_q[k];
      end else begin
        avg_top = e2_sub ^ e2_cout_q[k];
      end
      case (e2_ew_q)
        NK_SEW_8: begin
          avg_half[8*k+7] = avg_top;
          sum_lsb[k]      = e2_sum_q[8*k];
          sum_bit1[k]     = e2_sum_q[8*k+1];
        end
        NK_SEW_16: begin
          if (k < 4) begin
            avg_half[16*k+15] = avg_top;
            sum_lsb[k]        = e2_sum_q[16*k];
            sum_bit1[k]       = e2_sum_q[16*k+1];
          end
        end
        NK_SEW_32: begin
          if (k < 2) begin
            avg_half[32*k+31] = avg_top;
            sum_lsb[k]        = e2_sum_q[32*k];
            sum_bit1[k]       = e2_sum_q[32*k+1];
          end
        end
        default: begin
          if (k < 1) begin
            avg_half[63] = avg_top;
            sum_lsb[k]   = e2_sum_q[0];
            sum_bit1[k]  = e2_sum_q[1];
          end
        end
      endcase
      avg_rnd[k] = round_inc(e2_vxrm_q, sum_bit1[k], sum_lsb[k], 1'b0);
    end
  end

  wire [63:0] round_sum;
  wire [ 7:0] round_cout;

  nk_lane_add u_round (
      .ew_i  (e2_ew_q),
      .a_i   (e2_avg ? avg_half : e2_shr_q),
      .b_i   (64'd0),
      .cin_i (e2_avg ? avg_rnd : e2_rnd_q),
      .sum_o (round_sum),
      .cout_o(round_cout)
  );

  // ---------------------------------------------------------------- compares
  wire [ 7:0] lt_u = ~e2_cout_q;
  wire [ 7:0] lt_s = ((sign_x ^ sign_y) & sign_x) | (~(sign_x ^ sign_y) & sign_sum);

  reg  [ 7:0] mbits_e3;
  reg  [ 7:0] sat_e3;
  reg  [ 7:0] sat_neg_e3;
  reg  [63:0] res_e3;

  always @* begin
    case (e2_op_q)
      NK_ALU_SEQ:  mbits_e3 = e2_eq_q;
      NK_ALU_SNE:  mbits_e3 = ~e2_eq_q;
      NK_ALU_SLTU: mbits_e3 = lt_u;
      NK_ALU_SLT:  mbits_e3 = lt_s;
      NK_ALU_SLEU: mbits_e3 = lt_u | e2_eq_q;
      NK_ALU_SLE:  mbits_e3 = lt_s | e2_eq_q;
      NK_ALU_SGTU: mbits_e3 = ~(lt_u | e2_eq_q);
      NK_ALU_SGT:  mbits_e3 = ~(lt_s | e2_eq_q);
      NK_ALU_MADC: mbits_e3 = e2_cout_q;
      NK_ALU_MSBC: mbits_e3 = ~e2_cout_q;
      default:     mbits_e3 = 8'd0;
    endcase

    // Saturation of the single-width fixed-point adds, applied in E4.
    sat_neg_e3 = sign_x;
    case (e2_op_q)
      NK_ALU_SADDU: begin
        sat_e3     = e2_cout_q;
        sat_neg_e3 = 8'd0;
      end
      NK_ALU_SSUBU: begin
        sat_e3     = ~e2_cout_q;
        sat_neg_e3 = 8'hff;
      end
      NK_ALU_SADD: sat_e3 = ~(sign_x ^ sign_y) & (sign_sum ^ sign_x);
      NK_ALU_SSUB: sat_e3 = (sign_x ^ sign_y) & (sign_sum ^ sign_x);
      default:     sat_e3 = 8'd0;
    endcase

    case (e2_op_q)
      NK_ALU_AND, NK_ALU_OR, NK_ALU_XOR, NK_ALU_MAND, NK_ALU_MNAND, NK_ALU_MANDN, NK_ALU_MXOR,
      NK_ALU_MOR, NK_ALU_MNOR, NK_ALU_MORN, NK_ALU_MXNOR:
      res_e3 = e2_logic_q;
      NK_ALU_SLL: res_e3 = e2_shl_q;
      NK_ALU_SRL, NK_ALU_SRA, NK_ALU_NSRL, NK_ALU_NSRA: res_e3 = e2_shr_q;
      NK_ALU_SSRL, NK_ALU_SSRA, NK_ALU_NCLIPU, NK_ALU_NCLIP, NK_ALU_AADDU, NK_ALU_AADD,
      NK_ALU_ASUBU, NK_ALU_ASUB:
      res_e3 = round_sum;
      NK_ALU_MINU:
      res_e3 = (e2_x_q & slot_bits(lt_u, e2_ew_q)) | (e2_y_q & ~slot_bits(lt_u, e2_ew_q));
      NK_ALU_MIN:
      res_e3 = (e2_x_q & slot_bits(lt_s, e2_ew_q)) | (e2_y_q & ~slot_bits(lt_s, e2_ew_q));
      NK_ALU_MAXU:
      res_e3 = (e2_y_q & slot_bits(lt_u, e2_ew_q)) | (e2_x_q & ~slot_bits(lt_u, e2_ew_q));
      NK_ALU_MAX:
      res_e3 = (e2_y_q & slot_bits(lt_s, e2_ew_q)) | (e2_x_q & ~slot_bits(lt_s, e2_ew_q));
      NK_ALU_MERGE:
      res_e3 = (e2_y_q & slot_bits(e2_v0_q, e2_ew_q)) | (e2_x_q & ~slot_bits(e2_v0_q, e2_ew_q));
      NK_ALU_MV: res_e3 = e2_y_q;
      NK_ALU_ID, NK_ALU_ZEXT2, NK_ALU_ZEXT4, NK_ALU_ZEXT8, NK_ALU_SEXT2, NK_ALU_SEXT4, NK_ALU_SEXT8:
      res_e3 = e2_x_q;
      default: res_e3 = e2_sum_q;
    endcase
  end

  // ---------------------------------------------------------------- E3 registers
  reg                     e3_valid_q;
  reg [   NK_LN_OP_W-1:0] e3_op_q;
  reg [     NK_SEW_W-1:0] e3_sew_q;
  reg [     NK_SEW_W-1:0] e3_ew_q;
  reg [  NK_LN_TAG_W-1:0] e3_tag_q;
  reg [NK_VRF_ADDR_W-1:0] e3_vd_q;
  reg                     e3_first_q;
  reg                     e3_last_q;
  reg                     e3_part_q;
  reg [              5:0] e3_off_q;
  reg [             63:0] e3_res_q;
  reg [              7:0] e3_mbits_q;
  reg [              7:0] e3_sat_q;
  reg [              7:0] e3_sat_neg_q;
  reg [             63:0] e3_c_q;
  reg [             63:0] e3_en_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_valid_q <= 1'b0;
      e3_op_q    <= {NK_LN_OP_W{1'b0}};
      e3_first_q <= 1'b0;
      e3_last_q  <= 1'b0;
      e3_part_q  <= 1'b0;
    end else begin
      e3_valid_q <= e2_valid_q;
      if (e2_valid_q) begin
        e3_op_q    <= e2_op_q;
        e3_first_q <= e2_first_q;
        e3_last_q  <= e2_last_q;
        e3_part_q  <= e2_part_q;
      end
    end
  end

  always @(posedge clk_i) begin
    if (e2_valid_q) begin
      e3_sew_q     <= e2_sew_q;
      e3_ew_q      <= e2_ew_q;
      e3_tag_q     <= e2_tag_q;
      e3_vd_q      <= e2_vd_q;
      e3_off_q     <= e2_off_q;
      e3_res_q     <= res_e3;
      e3_mbits_q   <= mbits_e3;
      e3_sat_q     <= sat_e3;
      e3_sat_neg_q <= sat_neg_e3;
      e3_c_q       <= e2_c_q;
      e3_en_q      <= e2_en_q;
    end
  end

  // ==========================================================================
  // E4: saturation, narrowing, merge and write-back
  // ==========================================================================

  wire e3_narrow = (e3_op_q == NK_ALU_NSRL) || (e3_op_q == NK_ALU_NSRA) ||
      (e3_op_q == NK_ALU_NCLIPU) || (e3_op_q == NK_ALU_NCLIP);
  wire e3_mask_out = ((e3_op_q >= NK_ALU_SEQ) && (e3_op_q <= NK_ALU_SGT)) ||
      (e3_op_q == NK_ALU_MADC) || (e3_op_q == NK_ALU_MSBC);
  wire e3_mlogic = (e3_op_q >= NK_ALU_MAND) && (e3_op_q <= NK_ALU_MXNOR);
  wire e3_red = (e3_op_q >= NK_ALU_REDSUM) && (e3_op_q <= NK_ALU_WREDSUM);
  wire [7:0] e3_slots = e3_en_q[7:0] & slot_valid(e3_ew_q);
  wire [7:0] sat_slots = e3_sat_q & e3_slots;

  reg [63:0] sat_word;
  reg [31:0] narrow_half;
  reg [7:0] clip_sat;
  reg [63:0] narrow_mask;

  // Narrowing clips saturate the rounded wide element to the narrow width.
  always @* begin
    sat_word    = e3_res_q;
    narrow_half = 32'd0;
    clip_sat    = 8'd0;
    for (k = 0; k < 8; k = k + 1) begin
      if (sat_slots[k]) begin
        case (e3_ew_q)
          NK_SEW_8:  sat_word[8*k+:8] = e3_sat_neg_q[k] ? 8'h80 : 8'h7f;
          NK_SEW_16: sat_word[16*k+:16] = e3_sat_neg_q[k] ? 16'h8000 : 16'h7fff;
          NK_SEW_32: sat_word[32*k+:32] = e3_sat_neg_q[k] ? 32'h8000_0000 : 32'h7fff_ffff;
          default:   sat_word = e3_sat_neg_q[k] ? 64'h8000_0000_0000_0000 : 64'h7fff_ffff_ffff_ffff;
        endcase
        if ((e3_op_q == NK_ALU_SADDU) || (e3_op_q == NK_ALU_SSUBU)) begin
          case (e3_ew_q)
            NK_SEW_8:  sat_word[8*k+:8] = {8{!e3_sat_neg_q[k]}};
            NK_SEW_16: sat_word[16*k+:16] = {16{!e3_sat_neg_q[k]}};
            NK_SEW_32: sat_word[32*k+:32] = {32{!e3_sat_neg_q[k]}};
            default:   sat_word = {64{!e3_sat_neg_q[k]}};
          endcase
        end
      end
    end

    case (e3_sew_q)
      NK_SEW_8: begin
        for (k = 0; k < 4; k = k + 1) begin
          narrow_half[8*k+:8] = e3_res_q[16*k+:8];
          if (e3_op_q == NK_ALU_NCLIPU && e3_res_q[16*k+8+:8] != 8'd0) begin
            clip_sat[k] = 1'b1;
            narrow_half[8*k+:8] = 8'hff;
          end
          if (e3_op_q == NK_ALU_NCLIP && e3_res_q[16*k+7+:9] != 9'd0 &&
              e3_res_q[16*k+7+:9] != 9'h1ff) begin
            clip_sat[k] = 1'b1;
            narrow_half[8*k+:8] = e3_res_q[16*k+15] ? 8'h80 : 8'h7f;
          end
        end
      end
      NK_SEW_16: begin
        for (k = 0; k < 2; k = k + 1) begin
          narrow_half[16*k+:16] = e3_res_q[32*k+:16];
          if (e3_op_q == NK_ALU_NCLIPU && e3_res_q[32*k+16+:16] != 16'd0) begin
            clip_sat[k] = 1'b1;
            narrow_half[16*k+:16] = 16'hffff;
          end
          if (e3_op_q == NK_ALU_NCLIP && e3_res_q[32*k+15+:17] != 17'd0 &&
              e3_res_q[32*k+15+:17] != 17'h1ffff) begin
            clip_sat[k] = 1'b1;
            narrow_half[16*k+:16] = e3_res_q[32*k+31] ? 16'h8000 : 16'h7fff;
          end
        end
      end
      default: begin
        narrow_half = e3_res_q[31:0];
        if (e3_op_q == NK_ALU_NCLIPU && e3_res_q[63:32] != 32'd0) begin
          clip_sat[0] = 1'b1;
          narrow_half = 32'hffff_ffff;
        end
        if (e3_op_q == NK_ALU_NCLIP && e3_res_q[63:31] != 33'd0 &&
            e3_res_q[63:31] != 33'h1_ffff_ffff) begin
          clip_sat[0] = 1'b1;
          narrow_half = e3_res_q[63] ? 32'h8000_0000 : 32'h7fff_ffff;
        end
      end
    endcase
    narrow_mask = slot_bits(e3_slots, e3_sew_q);
  end

  // ---------------------------------------------------------------- narrowing hold and mask assembly
  reg  [31:0] hold_data_q;
  reg  [31:0] hold_mask_q;
  reg  [63:0] mask_acc_q;
  wire [63:0] mask_base = e3_first_q ? e3_c_q : mask_acc_q;
  wire [63:0] mask_en = {56'd0, e3_slots} << e3_off_q;
  wire [63:0] mask_new = (mask_base & ~mask_en) | (({56'd0, e3_mbits_q & e3_slots}) << e3_off_q);

  always @(posedge clk_i) begin
    if (e3_valid_q && e3_narrow && !e3_part_q) begin
      hold_data_q <= narrow_half;
      hold_mask_q <= narrow_mask[31:0];
    end
    if (e3_valid_q && e3_mask_out) begin
      mask_acc_q <= mask_new;
    end
  end

  // ---------------------------------------------------------------- result word
  reg [63:0] word_e4;
  reg [63:0] keep_e4;
  reg        we_e4;
  reg        sat_e4;

  always @* begin
    we_e4   = 1'b1;
    keep_e4 = slot_bits(e3_slots, e3_ew_q);
    word_e4 = sat_word;
    sat_e4  = |sat_slots;
    if (e3_narrow) begin
      we_e4   = e3_part_q;
      word_e4 = {narrow_half, hold_data_q};
      keep_e4 = {narrow_mask[31:0], hold_mask_q};
      sat_e4  = |(clip_sat & e3_slots);
    end else if (e3_mask_out) begin
      we_e4   = e3_last_q;
      word_e4 = mask_new;
      keep_e4 = {64{1'b1}};
    end else if (e3_mlogic) begin
      keep_e4 = e3_en_q;
    end else if (e3_red) begin
      we_e4 = 1'b0;
    end
  end

  // ==========================================================================
  // Divider
  // ==========================================================================

  wire                     div_busy;
  wire                     div_done;
  wire [             63:0] div_word;
  wire [NK_VRF_ADDR_W-1:0] div_vd;
  wire [  NK_LN_TAG_W-1:0] div_tag;

  nk_lane_div u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (e1_valid_q && e1_div),
      .op_i      (e1_op_q),
      .sew_i     (e1_sew_q),
      .dividend_i(e1_x_q),
      .divisor_i (e1_y_q),
      .old_i     (e1_c_q),
      .keep_i    (slot_bits(e1_en_q[7:0] & slot_valid(e1_sew_q), e1_sew_q)),
      .vd_i      (e1_vd_q),
      .tag_i     (e1_tag_q),
      .busy_o    (div_busy),
      .done_o    (div_done),
      .word_o    (div_word),
      .vd_o      (div_vd),
      .tag_o     (div_tag)
  );

  // ---------------------------------------------------------------- write queue push
  always @* begin
    wq_push_o = e3_valid_q || div_done;
    wq_we_o   = div_done ? 1'b1 : we_e4;
    wq_addr_o = div_done ? div_vd : e3_vd_q;
    wq_data_o = div_done ? div_word : ((word_e4 & keep_e4) | (e3_c_q & ~keep_e4));
    wq_tag_o  = div_done ? div_tag : e3_tag_q;
    wq_sat_o  = !div_done && sat_e4;
  end

  // ---------------------------------------------------------------- status
  wire unused_bits = ^{round_cout, narrow_mask[63:32]};

  assign busy_o = div_busy || (e1_valid_q && e1_div);
  assign inflight_o = {2'd0, e1_valid_q} + {2'd0, e2_valid_q} + {2'd0, e3_valid_q} +
      {2'd0, div_busy};
  assign idle_o = !e1_valid_q && !e2_valid_q && !e3_valid_q && !div_busy;

endmodule
