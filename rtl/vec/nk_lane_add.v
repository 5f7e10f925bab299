// ============================================================================
// nk_lane_add.v : SIMD adder with per-element carries
// ============================================================================

module nk_lane_add (
    ew_i,
    a_i,
    b_i,
    cin_i,
    sum_o,
    cout_o
);

  `include "nk_lane.vh"

  parameter BYTES = 8;

  localparam ELEM_W = $clog2(BYTES);

  input wire [NK_SEW_W-1:0] ew_i;
  input wire [8*BYTES-1:0] a_i;
  input wire [8*BYTES-1:0] b_i;
  input wire [BYTES-1:0] cin_i;
  output reg [8*BYTES-1:0] sum_o;
  output reg [BYTES-1:0] cout_o;

  // Bytes sit nine bits apart. The bit below each byte either propagates the
  // carry of the byte below (1 + 0) or starts an element with its own carry
  // (cin + cin), so one wide add serves every element width.
  reg     [9*BYTES-1:0] a_wide;
  reg     [9*BYTES-1:0] b_wide;
  reg     [  9*BYTES:0] total;
  reg     [  BYTES-1:0] start;
  reg     [  BYTES-1:0] last;
  reg     [ ELEM_W-1:0] elem;
  integer               byte_idx;

  always @* begin
    for (byte_idx = 0; byte_idx < BYTES; byte_idx = byte_idx + 1) begin
      case (ew_i)
        NK_SEW_8: begin
          start[byte_idx] = 1'b1;
          last[byte_idx]  = 1'b1;
        end
        NK_SEW_16: begin
          start[byte_idx] = (byte_idx[0] == 1'b0);
          last[byte_idx]  = (byte_idx[0] == 1'b1);
        end
        NK_SEW_32: begin
          start[byte_idx] = (byte_idx[1:0] == 2'd0);
          last[byte_idx]  = (byte_idx[1:0] == 2'd3);
        end
        default: begin
          start[byte_idx] = (byte_idx[2:0] == 3'd0);
          last[byte_idx]  = (byte_idx[2:0] == 3'd7);
        end
      endcase
      elem = byte_idx[ELEM_W-1:0] >> ew_i;
      a_wide[9*byte_idx+:9] = {a_i[8*byte_idx+:8], start[byte_idx] ? cin_i[elem] : 1'b1};
      b_wide[9*byte_idx+:9] = {b_i[8*byte_idx+:8], start[byte_idx] ? cin_i[elem] : 1'b0};
    end

    total  = {1'b0, a_wide} + {1'b0, b_wide};

    cout_o = {BYTES{1'b0}};
    for (byte_idx = 0; byte_idx < BYTES; byte_idx = byte_idx + 1) begin
      sum_o[8*byte_idx+:8] = total[9*byte_idx+1+:8];
      if (last[byte_idx]) begin
        case (ew_i)
          NK_SEW_8:  cout_o[byte_idx] = total[9*byte_idx+9];
          NK_SEW_16: cout_o[byte_idx>>1] = total[9*byte_idx+9];
          NK_SEW_32: cout_o[byte_idx>>2] = total[9*byte_idx+9];
          default:   cout_o[byte_idx>>3] = total[9*byte_idx+9];
        endcase
      end
    end
  end

endmodule
