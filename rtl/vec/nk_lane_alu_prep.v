// ============================================================================
// nk_lane_alu_prep.v : ALU operand preparation
// ============================================================================

module nk_lane_alu_prep (
    entry_i,
    a_i,
    b_i,
    lane_idx_i,
    ew_o,
    x_o,
    y_o,
    swap_o,
    invert_o,
    cin_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lane_fn.vh"

  input wire [NK_LN_AQ_W-1:0] entry_i;
  input wire [NK_LANE_W-1:0] a_i;
  input wire [NK_LANE_W-1:0] b_i;
  input wire [1:0] lane_idx_i;
  output wire [NK_SEW_W-1:0] ew_o;
  output reg [NK_LANE_W-1:0] x_o;
  output reg [NK_LANE_W-1:0] y_o;
  output reg swap_o;
  output reg invert_o;
  output reg [7:0] cin_o;

  // ==========================================================================
  // Element helpers
  // ==========================================================================

  // Widens the low elements of src from EEW from to EEW to.
  function automatic [63:0] widen;
    input [63:0] src;
    input [1:0] from;
    input [1:0] to;
    input sgn;
    integer idx;
    begin
      widen = src;
      if (to == NK_SEW_16) begin
        for (idx = 0; idx < 4; idx = idx + 1) begin
          widen[16*idx+:16] = {{8{sgn & src[8*idx+7]}}, src[8*idx+:8]};
        end
      end else if (to == NK_SEW_32) begin
        for (idx = 0; idx < 2; idx = idx + 1) begin
          if (from == NK_SEW_8) begin
            widen[32*idx+:32] = {{24{sgn & src[8*idx+7]}}, src[8*idx+:8]};
          end else begin
            widen[32*idx+:32] = {{16{sgn & src[16*idx+15]}}, src[16*idx+:16]};
          end
        end
      end else if (to == NK_SEW_64) begin
        case (from)
          NK_SEW_8:  widen = {{56{sgn & src[7]}}, src[7:0]};
          NK_SEW_16: widen = {{48{sgn & src[15]}}, src[15:0]};
          default:   widen = {{32{sgn & src[31]}}, src[31:0]};
        endcase
      end
    end
  endfunction

  // Identity of a reduction at element width sew.
  function automatic [63:0] red_identity;
    input [6:0] code;
    input [1:0] width;
    reg [63:0] below_msb;
    begin
      red_identity = 0;
      case (width)
        NK_SEW_8:  below_msb = replicate(64'h7f, width);
        NK_SEW_16: below_msb = replicate(64'h7fff, width);
        NK_SEW_32: below_msb = replicate(64'h7fff_ffff, width);
        default:   below_msb = 64'h7fff_ffff_ffff_ffff;
      endcase
      case (code)
        NK_ALU_REDAND, NK_ALU_REDMINU: red_identity = {64{1'b1}};
        NK_ALU_REDMIN:                 red_identity = below_msb;
        NK_ALU_REDMAX:                 red_identity = ~below_msb;
        default:                       red_identity = 64'd0;
      endcase
    end
  endfunction

  // ==========================================================================
  // Decode
  // ==========================================================================

  wire [NK_LN_OP_W-1:0] op = entry_i[NK_LN_A_OP+:NK_LN_OP_W];
  wire [NK_SEW_W-1:0] sew = entry_i[NK_LN_A_SEW+:NK_SEW_W];
  wire vm = entry_i[NK_LN_A_VM];
  wire [NK_LN_PART_W-1:0] part = entry_i[NK_LN_A_PART+:NK_LN_PART_W];
  wire [NK_LN_MIDX_W-1:0] midx = entry_i[NK_LN_A_MIDX+:NK_LN_MIDX_W];
  wire [7:0] elem_en = entry_i[NK_LN_A_EN+:8];
  wire [7:0] v0_window = entry_i[NK_LN_A_V0+:8];

  wire op_wide = (op >= NK_ALU_WADDU) && (op <= NK_ALU_WSUB);
  wire op_widew = (op >= NK_ALU_WADDUW) && (op <= NK_ALU_WSUBW);
  wire op_ext = (op >= NK_ALU_ZEXT2) && (op <= NK_ALU_SEXT8);
  wire op_narrow = (op == NK_ALU_NSRL) || (op == NK_ALU_NSRA) || (op == NK_ALU_NCLIPU) ||
      (op == NK_ALU_NCLIP);
  wire op_red = (op >= NK_ALU_REDSUM) && (op <= NK_ALU_WREDSUM);
  wire op_wred = (op == NK_ALU_WREDSUMU) || (op == NK_ALU_WREDSUM);
  wire op_mlogic = (op >= NK_ALU_MAND) && (op <= NK_ALU_MXNOR);
  wire op_signed_widen = (op == NK_ALU_WADD) || (op == NK_ALU_WSUB) || (op == NK_ALU_WADDW) ||
      (op == NK_ALU_WSUBW) || (op == NK_ALU_WREDSUM);

  wire [NK_SEW_W-1:0] ew = (op_wide || op_widew || op_narrow || op_wred) ? sew + 2'd1 : sew;

  // ---------------------------------------------------------------- operands
  wire [63:0] a_vec = a_i;
  reg [1:0] ext_log;
  reg [63:0] ext_chunk;
  reg [63:0] index_vec;
  reg [63:0] b_red;
  reg [63:0] init_red;
  reg [63:0] x_form;
  integer k;

  always @* begin
    case (op)
      NK_ALU_ZEXT2, NK_ALU_SEXT2: ext_log = 2'd1;
      NK_ALU_ZEXT4, NK_ALU_SEXT4: ext_log = 2'd2;
      default:                    ext_log = 2'd3;
    endcase
    ext_chunk = b_i >> ({3'd0, part} << (3'd6 - {1'b0, ext_log}));

    index_vec = 64'd0;
    for (k = 0; k < 8; k = k + 1) begin
      case (sew)
        NK_SEW_8:  index_vec[8*k+:8] = {midx[5:0] + k[5:0], lane_idx_i};
        NK_SEW_16: if (k < 4) index_vec[16*k+:16] = {7'd0, midx + k[6:0], lane_idx_i};
        NK_SEW_32: if (k < 2) index_vec[32*k+:32] = {23'd0, midx + k[6:0], lane_idx_i};
        default:   if (k < 1) index_vec[63:0] = {55'd0, midx, lane_idx_i};
      endcase
    end

    b_red = op_wred ? widen({32'd0, part[0] ? b_i[63:32] : b_i[31:0]}, sew, ew, op_signed_widen) :
        b_i;
    init_red = red_identity(op_wred ? NK_ALU_REDSUM : op, ew);
    if (lane_idx_i == 2'd0) begin
      case (ew)
        NK_SEW_8:  init_red[7:0] = a_i[7:0];
        NK_SEW_16: init_red[15:0] = a_i[15:0];
        NK_SEW_32: init_red[31:0] = a_i[31:0];
        default:   init_red = a_i;
      endcase
    end

    x_form = b_i;
    y_o = a_vec;
    if (op_wide) begin
      x_form = widen({32'd0, part[0] ? b_i[63:32] : b_i[31:0]}, sew, ew, op_signed_widen);
      y_o = widen({32'd0, part[0] ? a_vec[63:32] : a_vec[31:0]}, sew, ew, op_signed_widen);
    end else if (op_widew) begin
      y_o = widen({32'd0, part[0] ? a_vec[63:32] : a_vec[31:0]}, sew, ew, op_signed_widen);
    end else if (op_narrow) begin
      y_o = widen({32'd0, part[0] ? a_vec[63:32] : a_vec[31:0]}, sew, ew, 1'b0);
    end else if (op_ext) begin
      x_form = widen(ext_chunk, sew - ext_log, sew, op >= NK_ALU_SEXT2);
      y_o = 64'd0;
    end else if (op == NK_ALU_ID) begin
      x_form = index_vec;
    end else if (op_red) begin
      x_form = b_red;
      y_o = init_red;
    end else if (op_mlogic) begin
      y_o = a_i;
    end
  end

  // ---------------------------------------------------------------- reduction masking
  reg [ 7:0] red_en;
  reg [63:0] x_red_masked;

  // Disabled elements of a reduction contribute the identity, and x of a
  // reduction is only ever read as the adder's first operand.
  always @* begin
    red_en = elem_en & slot_valid(ew);
    x_red_masked = (x_form & slot_bits(red_en, ew)) |
        (red_identity(op_wred ? NK_ALU_REDSUM : op, ew) & ~slot_bits(red_en, ew));
    x_o = op_red ? x_red_masked : x_form;
  end

  // ---------------------------------------------------------------- adder operands
  // The adder adds x and y, or y and the inverse of x with swap_o, or x and
  // the inverse of y with invert_o. E2 forms the operands from the stored x
  // and y, so they are not registered twice.
  always @* begin
    swap_o   = 1'b0;
    invert_o = 1'b0;
    cin_o    = 8'd0;
    case (op)
      NK_ALU_RSUB: begin
        swap_o = 1'b1;
        cin_o  = 8'hff;
      end
      NK_ALU_ADC: cin_o = v0_window;
      NK_ALU_MADC: cin_o = vm ? 8'h00 : v0_window;
      NK_ALU_SBC: begin
        invert_o = 1'b1;
        cin_o    = ~v0_window;
      end
      NK_ALU_MSBC: begin
        invert_o = 1'b1;
        cin_o    = vm ? 8'hff : ~v0_window;
      end
      NK_ALU_SUB, NK_ALU_WSUBU, NK_ALU_WSUB, NK_ALU_WSUBUW, NK_ALU_WSUBW, NK_ALU_SSUBU,
      NK_ALU_SSUB, NK_ALU_ASUBU, NK_ALU_ASUB, NK_ALU_SEQ, NK_ALU_SNE, NK_ALU_SLTU, NK_ALU_SLT,
      NK_ALU_SLEU, NK_ALU_SLE, NK_ALU_SGTU, NK_ALU_SGT, NK_ALU_MINU, NK_ALU_MIN, NK_ALU_MAXU,
      NK_ALU_MAX: begin
        invert_o = 1'b1;
        cin_o    = 8'hff;
      end
      default: ;
    endcase
  end

  assign ew_o = ew;

  wire unused_bits = ^{entry_i[NK_LN_A_VXRM+:NK_VXRM_W], entry_i[NK_LN_A_VD+:NK_VRF_ADDR_W],
      entry_i[NK_LN_A_FIRST], entry_i[NK_LN_A_LAST], entry_i[NK_LN_A_RANGE+:NK_LN_RANGE_W]};

endmodule
