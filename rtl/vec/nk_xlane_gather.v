// ============================================================================
// nk_xlane_gather.v : slide window, mask counts and viota bits
// ============================================================================

module nk_xlane_gather (
    sew_i,
    s1v_i,
    s2v_i,
    shift_i,
    ins_i,
    ins_pos_i,
    scalar_i,
    midx_i,
    src0_i,
    src1_i,
    en_i,
    lin_src0_o,
    slide_lin_o,
    lane_count_o,
    lane_found_o,
    lane_first_o,
    iota_bits_o,
    slots_en_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lane_fn.vh"

  input wire [NK_SEW_W-1:0] sew_i;
  input wire s1v_i;
  input wire s2v_i;
  input wire [NK_XL_SHIFT_W-1:0] shift_i;
  input wire ins_i;
  input wire [NK_XL_SHIFT_W-1:0] ins_pos_i;
  input wire [63:0] scalar_i;
  input wire [NK_LN_MIDX_W-1:0] midx_i;
  input wire [NK_LANES*NK_LANE_W-1:0] src0_i;
  input wire [NK_LANES*NK_LANE_W-1:0] src1_i;
  input wire [NK_LANES*NK_LN_MASK_BITS-1:0] en_i;
  output wire [255:0] lin_src0_o;
  output wire [255:0] slide_lin_o;
  output reg [NK_LANES*8-1:0] lane_count_o;
  output reg [NK_LANES-1:0] lane_found_o;
  output reg [NK_LANES*9-1:0] lane_first_o;
  output reg [31:0] iota_bits_o;
  output reg [NK_LANES*8-1:0] slots_en_o;

  // Element e of a group sits in logical lane e mod 4, slot e / 4. Linear
  // order lists the bytes of the group in element order.
  function automatic [255:0] linearize;
    input [255:0] words;
    input [1:0] width;
    integer idx;
    begin
      linearize = 0;
      for (idx = 0; idx < 32; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  linearize[8*idx+:8] = words[64*(idx&3)+8*(idx>>2)+:8];
          NK_SEW_16: linearize[8*idx+:8] = words[64*((idx>>1)&3)+8*(((idx>>3)<<1)+(idx&1))+:8];
          NK_SEW_32: linearize[8*idx+:8] = words[64*((idx>>2)&3)+8*(((idx>>4)<<2)+(idx&3))+:8];
          default:   linearize[8*idx+:8] = words[64*((idx>>3)&3)+8*(idx&7)+:8];
        endcase
      end
    end
  endfunction

  // Index of the lowest set bit, by a tree of pairs: each level keeps the
  // lower half when it holds a set bit and adds one index bit.
  function automatic [6:0] lowest_index;
    input [127:0] bits;
    reg [63:0] any1;
    reg [63:0] idx1;
    reg [31:0] any2;
    reg [63:0] idx2;
    reg [15:0] any3;
    reg [47:0] idx3;
    reg [7:0] any4;
    reg [31:0] idx4;
    reg [3:0] any5;
    reg [19:0] idx5;
    reg any_low;
    reg [11:0] idx6;
    integer node;
    begin
      for (node = 0; node < 64; node = node + 1) begin
        any1[node] = bits[2*node] | bits[2*node+1];
        idx1[node] = !bits[2*node];
      end
      for (node = 0; node < 32; node = node + 1) begin
        any2[node] = any1[2*node] | any1[2*node+1];
        idx2[2*node+:2] = any1[2*node] ? {1'b0, idx1[2*node]} : {1'b1, idx1[2*node+1]};
      end
      for (node = 0; node < 16; node = node + 1) begin
        any3[node] = any2[2*node] | any2[2*node+1];
        idx3[3*node+:3] = any2[2*node] ? {1'b0, idx2[4*node+:2]} : {1'b1, idx2[4*node+2+:2]};
      end
      for (node = 0; node < 8; node = node + 1) begin
        any4[node] = any3[2*node] | any3[2*node+1];
        idx4[4*node+:4] = any3[2*node] ? {1'b0, idx3[6*node+:3]} : {1'b1, idx3[6*node+3+:3]};
      end
      for (node = 0; node < 4; node = node + 1) begin
        any5[node] = any4[2*node] | any4[2*node+1];
        idx5[5*node+:5] = any4[2*node] ? {1'b0, idx4[8*node+:4]} : {1'b1, idx4[8*node+4+:4]};
      end
      for (node = 0; node < 2; node = node + 1) begin
        idx6[6*node+:6] = any5[2*node] ? {1'b0, idx5[10*node+:5]} : {1'b1, idx5[10*node+5+:5]};
      end
      any_low = any5[0] | any5[1];
      lowest_index = any_low ? {1'b0, idx6[5:0]} : {1'b1, idx6[11:6]};
    end
  endfunction

  function automatic [7:0] popcount128;
    input [127:0] bits;
    reg [7:0] level[0:15];
    integer idx;
    integer width;
    begin
      popcount128 = 0;
      for (idx = 0; idx < 16; idx = idx + 1) begin
        level[idx] = popcount8(bits[8*idx+:8]);
      end
      for (width = 8; width >= 1; width = width >> 1) begin
        for (idx = 0; idx < 8; idx = idx + 1) begin
          if (idx < width) begin
            level[idx] = level[2*idx] + level[2*idx+1];
          end
        end
      end
      popcount128 = level[0];
    end
  endfunction

  integer lane;

  assign lin_src0_o = linearize(src0_i, sew_i);

  // ---------------------------------------------------------------- slide window
  // The inserted scalar is replicated to every element, and the insert mask
  // picks the element at ins_pos.
  wire [255:0] lin0 = s1v_i ? lin_src0_o : 256'd0;
  wire [255:0] lin1 = s2v_i ? linearize(src1_i, sew_i) : 256'd0;
  wire [  4:0] shift_bytes = shift_i << sew_i;
  wire [511:0] window = {lin1, lin0} >> {shift_bytes, 3'd0};
  wire [255:0] ins_data = {4{replicate(scalar_i, sew_i)}};
  reg  [255:0] ins_mask;
  reg  [  4:0] byte_pos;

  always @* begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      byte_pos = lane[4:0];
      ins_mask[8*lane+:8] = {8{ins_i && ((byte_pos >> sew_i) == ins_pos_i)}};
    end
  end

  assign slide_lin_o = (window[255:0] & ~ins_mask) | (ins_data & ins_mask);

  // ---------------------------------------------------------------- mask counts, first index, viota bits
  reg     [127:0] active;
  reg     [127:0] mask_word;
  reg     [127:0] slot_en;
  integer         j;

  always @* begin
    iota_bits_o = 32'd0;
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin
      active = {src1_i[lane*NK_LANE_W+:NK_LANE_W], src0_i[lane*NK_LANE_W+:NK_LANE_W]} &
          en_i[lane*NK_LN_MASK_BITS+:NK_LN_MASK_BITS];
      lane_count_o[lane*8+:8] = popcount128(active);
      lane_found_o[lane] = |active;
      lane_first_o[lane*9+:9] = {lowest_index(active), lane[1:0]};

      mask_word = {64'd0, src0_i[lane*NK_LANE_W+:NK_LANE_W]} >> midx_i[5:0];
      slot_en = en_i[lane*NK_LN_MASK_BITS+:NK_LN_MASK_BITS] >> midx_i;
      slots_en_o[lane*8+:8] = slot_en[7:0];
      for (j = 0; j < 8; j = j + 1) begin
        iota_bits_o[4*j+lane] = mask_word[j] & slot_en[j] && (j < (8 >> sew_i));
      end
    end
  end

  wire unused_bits = ^{window[511:256], slot_en[127:8], mask_word[127:8]};

endmodule
