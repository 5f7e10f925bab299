// ============================================================================
// nk_lane_shift.v : SIMD shifter with rounding increments
// ============================================================================

module nk_lane_shift (
    ew_i,
    x_i,
    amount_i,
    vxrm_i,
    left_i,
    arith_i,
    round_i,
    word_o,
    rnd_o
);

  `include "nk_lane.vh"

  localparam STAGES = 6;

  input wire [NK_SEW_W-1:0] ew_i;
  input wire [63:0] x_i;
  input wire [63:0] amount_i;
  input wire [NK_VXRM_W-1:0] vxrm_i;
  input wire left_i;
  input wire arith_i;
  input wire round_i;
  output wire [63:0] word_o;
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

  // Bytes per element, less one, at width ew.
  function automatic [2:0] byte_span;
    input [1:0] ew;
    begin
      case (ew)
        NK_SEW_8:  byte_span = 3'd0;
        NK_SEW_16: byte_span = 3'd1;
        NK_SEW_32: byte_span = 3'd3;
        default:   byte_span = 3'd7;
      endcase
    end
  endfunction

  function automatic [63:0] reverse;
    input [63:0] value;
    integer idx;
    begin
      for (idx = 0; idx < 64; idx = idx + 1) begin
        reverse[idx] = value[63-idx];
      end
    end
  endfunction

  integer b;
  integer i;
  integer s;

  // ==========================================================================
  // Element amount and fill of every byte
  // ==========================================================================

  reg [5:0] amount_byte[0:7];
  reg [5:0] amount_shift[0:7];
  reg [7:0] fill_byte;
  reg [2:0] offset_byte[0:7];

  always @* begin
    for (b = 0; b < 8; b = b + 1) begin
      case (ew_i)
        NK_SEW_8: begin
          amount_byte[b] = {3'd0, amount_i[8*b+:3]};
          fill_byte[b]   = x_i[8*b+7];
        end
        NK_SEW_16: begin
          amount_byte[b] = {2'd0, amount_i[16*(b>>1)+:4]};
          fill_byte[b]   = x_i[16*(b>>1)+15];
        end
        NK_SEW_32: begin
          amount_byte[b] = {1'b0, amount_i[32*(b>>2)+:5]};
          fill_byte[b]   = x_i[32*(b>>2)+31];
        end
        default: begin
          amount_byte[b] = amount_i[5:0];
          fill_byte[b]   = x_i[63];
        end
      endcase
      fill_byte[b]   = fill_byte[b] & arith_i & !left_i;
      offset_byte[b] = b[2:0] & byte_span(ew_i);
    end

    // A left shift runs right on the reversed word, where byte b holds byte
    // 7 - b of the operand.
    for (b = 0; b < 8; b = b + 1) begin
      amount_shift[b] = left_i ? amount_byte[7-b] : amount_byte[b];
    end
  end

  // ==========================================================================
  // Logarithmic right shift within each element
  // ==========================================================================

  reg [63:0] stage[0:STAGES];
  reg [ 5:0] position;
  reg [ 5:0] top;

  always @* begin
    stage[0] = left_i ? reverse(x_i) : x_i;
    for (s = 0; s < STAGES; s = s + 1) begin
      for (i = 0; i < 64; i = i + 1) begin
        position = {offset_byte[i>>3], i[2:0]};
        top = {byte_span(ew_i), 3'd7};
        if (!amount_shift[i>>3][s]) begin
          stage[s+1][i] = stage[s][i];
        end else if ((i + (1 << s) < 64) && ({1'b0, position} + (7'd1 << s) <= {1'b0, top})) begin
          stage[s+1][i] = stage[s][(i+(1<<s))&63];
        end else begin
          stage[s+1][i] = fill_byte[i>>3];
        end
      end
    end
  end

  assign word_o = left_i ? reverse(stage[STAGES]) : stage[STAGES];

  // ==========================================================================
  // Dropped bits of a right shift
  // ==========================================================================

  // Bit p of an element shifted right by a is the first dropped bit when
  // p + 1 = a and a lower dropped bit when p + 1 < a.
  reg [7:0] first_byte;
  reg [7:0] rest_byte;
  reg [6:0] reach;

  always @* begin
    for (b = 0; b < 8; b = b + 1) begin
      first_byte[b] = 1'b0;
      rest_byte[b]  = 1'b0;
      for (i = 0; i < 8; i = i + 1) begin
        reach = {1'b0, offset_byte[b], i[2:0]} + 7'd1;
        if (reach == {1'b0, amount_byte[b]}) begin
          first_byte[b] = first_byte[b] | x_i[8*b+i];
        end
        if (reach < {1'b0, amount_byte[b]}) begin
          rest_byte[b] = rest_byte[b] | x_i[8*b+i];
        end
      end
    end
  end

  // ---------------------------------------------------------------- rounding increments
  always @* begin
    rnd_o = 8'd0;
    case (ew_i)
      NK_SEW_8: begin
        for (b = 0; b < 8; b = b + 1) begin
          rnd_o[b] = round_inc(vxrm_i, word_o[8*b], first_byte[b], rest_byte[b]);
        end
      end
      NK_SEW_16: begin
        for (b = 0; b < 4; b = b + 1) begin
          rnd_o[b] = round_inc(vxrm_i, word_o[16*b], |first_byte[2*b+:2], |rest_byte[2*b+:2]);
        end
      end
      NK_SEW_32: begin
        for (b = 0; b < 2; b = b + 1) begin
          rnd_o[b] = round_inc(vxrm_i, word_o[32*b], |first_byte[4*b+:4], |rest_byte[4*b+:4]);
        end
      end
      default: rnd_o[0] = round_inc(vxrm_i, word_o[0], |first_byte, |rest_byte);
    endcase
    if (!round_i) begin
      rnd_o = 8'd0;
    end
  end

endmodule
