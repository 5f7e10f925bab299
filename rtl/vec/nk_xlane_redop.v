// ============================================================================
// nk_xlane_redop.v : SIMD combine step of the reduction tree
// ============================================================================

module nk_xlane_redop (
    op_i,
    sew_i,
    a_i,
    b_i,
    res_o
);

  `include "nk_lane.vh"

  input wire [2:0] op_i;
  input wire [NK_SEW_W-1:0] sew_i;
  input wire [63:0] a_i;
  input wire [63:0] b_i;
  output reg [63:0] res_o;

  localparam [2:0] RED_SUM = 3'd0;
  localparam [2:0] RED_AND = 3'd1;
  localparam [2:0] RED_OR = 3'd2;
  localparam [2:0] RED_XOR = 3'd3;
  localparam [2:0] RED_MINU = 3'd4;
  localparam [2:0] RED_MIN = 3'd5;
  localparam [2:0] RED_MAXU = 3'd6;

  wire        compare = op_i[2];
  wire [63:0] sum;
  wire [ 7:0] carry;

  nk_lane_add u_add (
      .ew_i  (sew_i),
      .a_i   (a_i),
      .b_i   (compare ? ~b_i : b_i),
      .cin_i (compare ? 8'hff : 8'h00),
      .sum_o (sum),
      .cout_o(carry)
  );

  // ---------------------------------------------------------------- a below b per element
  reg     [ 7:0] sign_a;
  reg     [ 7:0] sign_b;
  reg     [ 7:0] sign_d;
  reg     [ 7:0] a_less;
  reg     [63:0] pick_a;
  integer        k;

  always @* begin
    sign_a = 8'd0;
    sign_b = 8'd0;
    sign_d = 8'd0;
    for (k = 0; k < 8; k = k + 1) begin
      case (sew_i)
        NK_SEW_8: begin
          sign_a[k] = a_i[8*k+7];
          sign_b[k] = b_i[8*k+7];
          sign_d[k] = sum[8*k+7];
        end
        NK_SEW_16: begin
          if (k < 4) begin
            sign_a[k] = a_i[16*k+15];
            sign_b[k] = b_i[16*k+15];
            sign_d[k] = sum[16*k+15];
          end
        end
        NK_SEW_32: begin
          if (k < 2) begin
            sign_a[k] = a_i[32*k+31];
            sign_b[k] = b_i[32*k+31];
            sign_d[k] = sum[32*k+31];
          end
        end
        default: begin
          if (k < 1) begin
            sign_a[k] = a_i[63];
            sign_b[k] = b_i[63];
            sign_d[k] = sum[63];
          end
        end
      endcase
    end
    if (op_i[0]) begin
      a_less = ((sign_a ^ sign_b) & sign_a) | (~(sign_a ^ sign_b) & sign_d);
    end else begin
      a_less = ~carry;
    end
    for (k = 0; k < 8; k = k + 1) begin
      case (sew_i)
        NK_SEW_8:  pick_a[8*k+:8] = {8{a_less[k] ^ op_i[1]}};
        NK_SEW_16: pick_a[8*k+:8] = {8{a_less[k>>1] ^ op_i[1]}};
        NK_SEW_32: pick_a[8*k+:8] = {8{a_less[k>>2] ^ op_i[1]}};
        default:   pick_a[8*k+:8] = {8{a_less[0] ^ op_i[1]}};
      endcase
    end
    case (op_i)
      RED_SUM: res_o = sum;
      RED_AND: res_o = a_i & b_i;
      RED_OR: res_o = a_i | b_i;
      RED_XOR: res_o = a_i ^ b_i;
      RED_MINU, RED_MIN, RED_MAXU: res_o = (a_i & pick_a) | (b_i & ~pick_a);
      default: res_o = (a_i & pick_a) | (b_i & ~pick_a);
    endcase
  end

endmodule
