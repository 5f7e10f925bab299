// ============================================================================
// nk_lane_alu_result.v : ALU compares, rounding, saturation and write-back
// ============================================================================

module nk_lane_alu_result (
    clk_i,
    rst_ni,
    test_i,
    e2_valid_i,
    e2_op_i,
    e2_sew_i,
    e2_ew_i,
    e2_vxrm_i,
    e2_vd_i,
    e2_first_i,
    e2_last_i,
    e2_part_i,
    e2_offset_i,
    e2_x_i,
    e2_y_i,
    e2_sum_i,
    e2_cout_i,
    e2_word_i,
    e2_rnd_i,
    e2_eq_i,
    e2_old_i,
    e2_en_i,
    e2_v0_i,
    e2_range_i,
    div_done_i,
    div_word_i,
    div_vd_i,
    e3_valid_o,
    wq_push_o,
    wq_we_o,
    wq_addr_o,
    wq_data_o,
    wq_sat_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lane_fn.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire test_i;
  input wire e2_valid_i;
  input wire [NK_LN_OP_W-1:0] e2_op_i;
  input wire [NK_SEW_W-1:0] e2_sew_i;
  input wire [NK_SEW_W-1:0] e2_ew_i;
  input wire [NK_VXRM_W-1:0] e2_vxrm_i;
  input wire [NK_VRF_ADDR_W-1:0] e2_vd_i;
  input wire e2_first_i;
  input wire e2_last_i;
  input wire e2_part_i;
  input wire [5:0] e2_offset_i;
  input wire [63:0] e2_x_i;
  input wire [63:0] e2_y_i;
  input wire [63:0] e2_sum_i;
  input wire [7:0] e2_cout_i;
  input wire [63:0] e2_word_i;
  input wire [7:0] e2_rnd_i;
  input wire [7:0] e2_eq_i;
  input wire [63:0] e2_old_i;
  input wire [7:0] e2_en_i;
  input wire [7:0] e2_v0_i;
  input wire [NK_LN_RANGE_W-1:0] e2_range_i;
  input wire div_done_i;
  input wire [63:0] div_word_i;
  input wire [NK_VRF_ADDR_W-1:0] div_vd_i;
  output wire e3_valid_o;
  output reg wq_push_o;
  output reg wq_we_o;
  output reg [NK_VRF_ADDR_W-1:0] wq_addr_o;
  output reg [NK_LANE_W-1:0] wq_data_o;
  output reg wq_sat_o;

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

  integer        k;

  // ==========================================================================
  // E3: rounding add, compares and selection
  // ==========================================================================

  wire    [ 7:0] sign_x = slot_sign(e2_x_i, e2_ew_i);
  wire    [ 7:0] sign_y = slot_sign(e2_y_i, e2_ew_i);
  wire    [ 7:0] sign_sum = slot_sign(e2_sum_i, e2_ew_i);
  wire           e2_sub = (e2_op_i == NK_ALU_ASUBU) || (e2_op_i == NK_ALU_ASUB);
  wire           e2_avg_signed = (e2_op_i == NK_ALU_AADD) || (e2_op_i == NK_ALU_ASUB);
  wire           e2_avg = (e2_op_i >= NK_ALU_AADDU) && (e2_op_i <= NK_ALU_ASUB);

  reg     [63:0] avg_half;
  reg     [ 7:0] avg_rnd;
  reg            avg_top;
  reg     [ 7:0] sum_lsb;
  reg     [ 7:0] sum_bit1;

  // Averaging keeps the carry as an extra top bit and halves the sum.
  always @* begin
    avg_half = e2_sum_i >> 1;
    sum_lsb  = 8'd0;
    sum_bit1 = 8'd0;
    for (k = 0; k < 8; k = k + 1) begin
      if (e2_avg_signed) begin
        avg_top = sign_x[k] ^ (sign_y[k] ^ e2_sub) ^ e2_cout_i[k];
      end else begin
        avg_top = e2_sub ^ e2_cout_i[k];
      end
      case (e2_ew_i)
        NK_SEW_8: begin
          avg_half[8*k+7] = avg_top;
          sum_lsb[k]      = e2_sum_i[8*k];
          sum_bit1[k]     = e2_sum_i[8*k+1];
        end
        NK_SEW_16: begin
          if (k < 4) begin
            avg_half[16*k+15] = avg_top;
            sum_lsb[k]        = e2_sum_i[16*k];
            sum_bit1[k]       = e2_sum_i[16*k+1];
          end
        end
        NK_SEW_32: begin
          if (k < 2) begin
            avg_half[32*k+31] = avg_top;
            sum_lsb[k]        = e2_sum_i[32*k];
            sum_bit1[k]       = e2_sum_i[32*k+1];
          end
        end
        default: begin
          if (k < 1) begin
            avg_half[63] = avg_top;
            sum_lsb[k]   = e2_sum_i[0];
            sum_bit1[k]  = e2_sum_i[1];
          end
        end
      endcase
      avg_rnd[k] = round_inc(e2_vxrm_i, sum_bit1[k], sum_lsb[k], 1'b0);
    end
  end

  wire [63:0] round_sum;
  wire [ 7:0] round_cout;

  nk_lane_add u_round (
      .ew_i  (e2_ew_i),
      .a_i   (e2_avg ? avg_half : e2_word_i),
      .b_i   (64'd0),
      .cin_i (e2_avg ? avg_rnd : e2_rnd_i),
      .sum_o (round_sum),
      .cout_o(round_cout)
  );

  // ---------------------------------------------------------------- compares
  wire [ 7:0] lt_u = ~e2_cout_i;
  wire [ 7:0] lt_s = ((sign_x ^ sign_y) & sign_x) | (~(sign_x ^ sign_y) & sign_sum);

  reg  [ 7:0] mbits_e3;
  reg  [ 7:0] sat_e3;
  reg  [ 7:0] sat_neg_e3;
  reg  [63:0] res_e3;

  always @* begin
    case (e2_op_i)
      NK_ALU_SEQ:  mbits_e3 = e2_eq_i;
      NK_ALU_SNE:  mbits_e3 = ~e2_eq_i;
      NK_ALU_SLTU: mbits_e3 = lt_u;
      NK_ALU_SLT:  mbits_e3 = lt_s;
      NK_ALU_SLEU: mbits_e3 = lt_u | e2_eq_i;
      NK_ALU_SLE:  mbits_e3 = lt_s | e2_eq_i;
      NK_ALU_SGTU: mbits_e3 = ~(lt_u | e2_eq_i);
      NK_ALU_SGT:  mbits_e3 = ~(lt_s | e2_eq_i);
      NK_ALU_MADC: mbits_e3 = e2_cout_i;
      NK_ALU_MSBC: mbits_e3 = ~e2_cout_i;
      default:     mbits_e3 = 8'd0;
    endcase

    // Saturation of the single-width fixed-point adds, applied in E4.
    sat_neg_e3 = sign_x;
    case (e2_op_i)
      NK_ALU_SADDU: begin
        sat_e3     = e2_cout_i;
        sat_neg_e3 = 8'd0;
      end
      NK_ALU_SSUBU: begin
        sat_e3     = ~e2_cout_i;
        sat_neg_e3 = 8'hff;
      end
      NK_ALU_SADD: sat_e3 = ~(sign_x ^ sign_y) & (sign_sum ^ sign_x);
      NK_ALU_SSUB: sat_e3 = (sign_x ^ sign_y) & (sign_sum ^ sign_x);
      default:     sat_e3 = 8'd0;
    endcase

    case (e2_op_i)
      NK_ALU_AND, NK_ALU_OR, NK_ALU_XOR, NK_ALU_MAND, NK_ALU_MNAND, NK_ALU_MANDN, NK_ALU_MXOR,
      NK_ALU_MOR, NK_ALU_MNOR, NK_ALU_MORN, NK_ALU_MXNOR, NK_ALU_SLL, NK_ALU_SRL, NK_ALU_SRA,
      NK_ALU_NSRL, NK_ALU_NSRA:
      res_e3 = e2_word_i;
      NK_ALU_SSRL, NK_ALU_SSRA, NK_ALU_NCLIPU, NK_ALU_NCLIP, NK_ALU_AADDU, NK_ALU_AADD,
      NK_ALU_ASUBU, NK_ALU_ASUB:
      res_e3 = round_sum;
      NK_ALU_MINU:
      res_e3 = (e2_x_i & slot_bits(lt_u, e2_ew_i)) | (e2_y_i & ~slot_bits(lt_u, e2_ew_i));
      NK_ALU_MIN:
      res_e3 = (e2_x_i & slot_bits(lt_s, e2_ew_i)) | (e2_y_i & ~slot_bits(lt_s, e2_ew_i));
      NK_ALU_MAXU:
      res_e3 = (e2_y_i & slot_bits(lt_u, e2_ew_i)) | (e2_x_i & ~slot_bits(lt_u, e2_ew_i));
      NK_ALU_MAX:
      res_e3 = (e2_y_i & slot_bits(lt_s, e2_ew_i)) | (e2_x_i & ~slot_bits(lt_s, e2_ew_i));
      NK_ALU_MERGE:
      res_e3 = (e2_y_i & slot_bits(e2_v0_i, e2_ew_i)) | (e2_x_i & ~slot_bits(e2_v0_i, e2_ew_i));
      NK_ALU_MV: res_e3 = e2_y_i;
      NK_ALU_ID, NK_ALU_ZEXT2, NK_ALU_ZEXT4, NK_ALU_ZEXT8, NK_ALU_SEXT2, NK_ALU_SEXT4, NK_ALU_SEXT8:
      res_e3 = e2_x_i;
      default: res_e3 = e2_sum_i;
    endcase
  end

  // ---------------------------------------------------------------- E3 registers
  localparam E3_CTRL_W = NK_LN_OP_W + 3;
  localparam E3_DATA_W = 2 * NK_SEW_W + NK_VRF_ADDR_W + 6 + 2 * 64 + 4 * 8 + NK_LN_RANGE_W;

  wire                     e3_valid_q;
  wire [   NK_LN_OP_W-1:0] e3_op_q;
  wire                     e3_first_q;
  wire                     e3_last_q;
  wire                     e3_part_q;
  wire [     NK_SEW_W-1:0] e3_sew_q;
  wire [     NK_SEW_W-1:0] e3_ew_q;
  wire [NK_VRF_ADDR_W-1:0] e3_vd_q;
  wire [              5:0] e3_offset_q;
  wire [             63:0] e3_res_q;
  wire [              7:0] e3_mbits_q;
  wire [              7:0] e3_sat_q;
  wire [              7:0] e3_sat_neg_q;
  wire [             63:0] e3_old_q;
  wire [              7:0] e3_en_q;
  wire [NK_LN_RANGE_W-1:0] e3_range_q;

  nk_lane_stage #(
      .CTRL_W(E3_CTRL_W),
      .DATA_W(E3_DATA_W)
  ) u_e3 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(e2_valid_i),
      .ctrl_i({e2_op_i, e2_first_i, e2_last_i, e2_part_i}),
      .data_i({
        e2_sew_i,
        e2_ew_i,
        e2_vd_i,
        e2_offset_i,
        res_e3,
        mbits_e3,
        sat_e3,
        sat_neg_e3,
        e2_old_i,
        e2_en_i,
        e2_range_i
      }),
      .valid_o(e3_valid_q),
      .ctrl_o({e3_op_q, e3_first_q, e3_last_q, e3_part_q}),
      .data_o({
        e3_sew_q,
        e3_ew_q,
        e3_vd_q,
        e3_offset_q,
        e3_res_q,
        e3_mbits_q,
        e3_sat_q,
        e3_sat_neg_q,
        e3_old_q,
        e3_en_q,
        e3_range_q
      })
  );

  assign e3_valid_o = e3_valid_q;

  // ==========================================================================
  // E4: saturation, narrowing, merge and write-back
  // ==========================================================================

  wire e3_narrow = (e3_op_q == NK_ALU_NSRL) || (e3_op_q == NK_ALU_NSRA) ||
      (e3_op_q == NK_ALU_NCLIPU) || (e3_op_q == NK_ALU_NCLIP);
  wire e3_mask_out = ((e3_op_q >= NK_ALU_SEQ) && (e3_op_q <= NK_ALU_SGT)) ||
      (e3_op_q == NK_ALU_MADC) || (e3_op_q == NK_ALU_MSBC);
  wire e3_mlogic = (e3_op_q >= NK_ALU_MAND) && (e3_op_q <= NK_ALU_MXNOR);
  wire e3_red = (e3_op_q >= NK_ALU_REDSUM) && (e3_op_q <= NK_ALU_WREDSUM);
  wire [7:0] e3_slots = e3_en_q & slot_valid(e3_ew_q);
  wire [7:0] sat_slots = e3_sat_q & e3_slots;

  // A mask logical operation writes the mask bits of its body, one per bit.
  wire [63:0] mask_body = range_bits(
      e3_range_q[NK_LN_R_LO+:NK_LN_BOUND_W], e3_range_q[NK_LN_R_HI+:NK_LN_BOUND_W]
  );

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
  reg [31:0] hold_data_q;
  reg [31:0] hold_mask_q;
  reg [63:0] mask_word_q;
  wire [63:0] mask_base = e3_first_q ? e3_old_q : mask_word_q;
  wire [63:0] mask_en = {56'd0, e3_slots} << e3_offset_q;
  wire [63:0] mask_new = (mask_base & ~mask_en) | (({56'd0, e3_mbits_q & e3_slots}) << e3_offset_q);

  // A test word may fall between two words of one instruction, so it
  // leaves the narrowing half and the mask word of that instruction alone
  // and takes the old destination in place of the held half.
  wire clk_hold;
  wire clk_mask;

  nk_clk_gate u_hold_gate (
      .clk_i(clk_i),
      .en_i (e3_valid_q && e3_narrow && !e3_part_q && !test_i),
      .clk_o(clk_hold)
  );

  nk_clk_gate u_mask_gate (
      .clk_i(clk_i),
      .en_i (e3_valid_q && e3_mask_out && !test_i),
      .clk_o(clk_mask)
  );

  always @(posedge clk_hold) begin
    hold_data_q <= narrow_half;
    hold_mask_q <= narrow_mask[31:0];
  end

  always @(posedge clk_mask) begin
    mask_word_q <= mask_new;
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
      keep_e4 = {narrow_mask[31:0], hold_mask_q & {32{!test_i}}};
      sat_e4  = |(clip_sat & e3_slots);
    end else if (e3_mask_out) begin
      we_e4   = e3_last_q;
      word_e4 = mask_new;
      keep_e4 = {64{1'b1}};
    end else if (e3_mlogic) begin
      keep_e4 = mask_body;
    end else if (e3_red) begin
      we_e4 = 1'b0;
    end
  end

  // ---------------------------------------------------------------- write queue push
  always @* begin
    wq_push_o = e3_valid_q || div_done_i;
    wq_we_o   = div_done_i ? 1'b1 : we_e4;
    wq_addr_o = div_done_i ? div_vd_i : e3_vd_q;
    wq_data_o = div_done_i ? div_word_i : ((word_e4 & keep_e4) | (e3_old_q & ~keep_e4));
    wq_sat_o  = !div_done_i && sat_e4;
  end

  wire unused_bits = ^{round_cout, narrow_mask[63:32]};

endmodule
