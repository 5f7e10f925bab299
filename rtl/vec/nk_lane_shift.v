// ============================================================================
// nk_lane_shift.v : SIMD shifter with rounding increments
// ============================================================================

module nk_lane_shift (
    ew_i,
    x_i,
    amount_i,
    vxrm_i,
    arith_i,
    round_i,
    shr_o,
    shl_o,
    rnd_o
);

  `include "nk_lane.vh"

  input wire [NK_SEW_W-1:0] ew_i;
  input wire [63:0] x_i;
  input wire [63:0] amount_i;
  input wire [NK_VXRM_W-1:0] vxrm_i;
  input wire arith_i;
  input wire round_i;
  output reg [63:0] shr_o;
  output reg [63:0] shl_o;
  output reg [7:0] rnd_o;

  // Rounding increment for a right shift, from the last bit kept, the first
  // bit dropped and whether any lower dropped bit is set.
  function automatic round_inc;
    input [1:0] vxrm;
    input kept_lsb;
    input dropped_msb;
    input dropped_rest;
    begin
      round_inc = 0;
      case (vxrm)
        NK_VXRM_RNU: round_inc = dropped_msb;
        NK_VXRM_RNE: round_inc = dropped_msb & (dropped_rest | kept_lsb);
        NK_VXRM_RDN: round_inc = 1'b0;
        default:     round_inc = !kept_lsb & (dropped_msb | dropped_rest);
      endcase
    end
  endfunction

  // Each element is shifted with its dropped bits kept below it, which give
  // the rounding increment of vxrm.
  integer k;

  reg [16:0] wide8;
  reg [32:0] wide16;
  reg [64:0] wide32;
  reg [128:0] wide64;
  reg [5:0] amount;

  always @* begin
    shr_o  = 64'd0;
    shl_o  = 64'd0;
    rnd_o  = 8'd0;
    wide8  = 17'd0;
    wide16 = 33'd0;
    wide32 = 65'd0;
    wide64 = 129'd0;
    amount = 6'd0;
    case (ew_i)
      NK_SEW_8: begin
        for (k = 0; k < 8; k = k + 1) begin
          amount = {3'd0, amount_i[8*k+:3]};
          wide8 = $signed({arith_i & x_i[8*k+7], x_i[8*k+:8], 8'd0}) >>> amount;
          shr_o[8*k+:8] = wide8[15:8];
          shl_o[8*k+:8] = x_i[8*k+:8] << amount;
          rnd_o[k] = round_inc(vxrm_i, wide8[8], wide8[7], |wide8[6:0]);
        end
      end
      NK_SEW_16: begin
        for (k = 0; k < 4; k = k + 1) begin
          amount = {2'd0, amount_i[16*k+:4]};
          wide16 = $signed({arith_i & x_i[16*k+15], x_i[16*k+:16], 16'd0}) >>> amount;
          shr_o[16*k+:16] = wide16[31:16];
          shl_o[16*k+:16] = x_i[16*k+:16] << amount;
          rnd_o[k] = round_inc(vxrm_i, wide16[16], wide16[15], |wide16[14:0]);
        end
      end
      NK_SEW_32: begin
        for (k = 0; k < 2; k = k + 1) begin
          amount = {1'd0, amount_i[32*k+:5]};
          wide32 = $signed({arith_i & x_i[32*k+31], x_i[32*k+:32], 32'd0}) >>> amount;
          shr_o[32*k+:32] = wide32[63:32];
          shl_o[32*k+:32] = x_i[32*k+:32] << amount;
          rnd_o[k] = round_inc(vxrm_i, wide32[32], wide32[31], |wide32[30:0]);
        end
      end
      default: begin
        amount = amount_i[5:0];
        wide64 = $signed({arith_i & x_i[63], x_i, 64'd0}) >>> amount;
        shr_o = wide64[127:64];
        shl_o = x_i << amount;
        rnd_o[0] = round_inc(vxrm_i, wide64[64], wide64[63], |wide64[62:0]);
      end
    endcase
    if (!round_i) begin
      rnd_o = 8'd0;
    end
  end

  wire unused_bits = ^{wide8[16], wide16[32], wide32[64], wide64[128]};

endmodule
