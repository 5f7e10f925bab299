// ============================================================================
// nk_xlane_gather.v : slide window, mask counts and viota prefix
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
    iota_prefix_o,
    iota_total_o,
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
  output reg [6*32-1:0] iota_prefix_o;
  output reg [5:0] iota_total_o;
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

  // Index of the lowest set bit, from the isolated bit and an OR tree.
  function automatic [6:0] lowest_index;
    input [127:0] bits;
    reg [127:0] lowest;
    begin
      lowest = bits & (~bits + 128'd1);
      lowest_index[0] = |(lowest &{16{8'haa}});
      lowest_index[1] = |(lowest &{16{8'hcc}});
      lowest_index[2] = |(lowest &{16{8'hf0}});
      lowest_index[3] = |(lowest &{8{16'hff00}});
      lowest_index[4] = |(lowest &{4{32'hffff_0000}});
      lowest_index[5] = |(lowest &{2{64'hffff_ffff_0000_0000}});
      lowest_index[6] = |(lowest &{{64{1'b1}}, 64'd0});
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
  wire [255:0] lin0 = s1v_i ? linearize(src0_i, sew_i) : 256'd0;
  wire [255:0] lin1 = s2v_i ? linearize(src1_i, sew_i) : 256'd0;
  wire [  4:0] shift_bytes = shift_i << sew_i;
  wire [511:0] window = {lin1, lin0} >> {shift_bytes, 3'd0};
  wire [  4:0] ins_byte = ins_pos_i << sew_i;
  reg  [255:0] ins_mask;
  wire [255:0] ins_data = {192'd0, scalar_i} << {ins_byte, 3'd0};

  always @* begin
    case (sew_i)
      NK_SEW_8:  ins_mask = {248'd0, 8'hff};
      NK_SEW_16: ins_mask = {240'd0, 16'hffff};
      NK_SEW_32: ins_mask = {224'd0, 32'hffff_ffff};
      default:   ins_mask = {192'd0, 64'hffff_ffff_ffff_ffff};
    endcase
    if (ins_i) begin
      ins_mask = ins_mask << {ins_byte, 3'd0};
    end else begin
      ins_mask = 256'd0;
    end
  end

  assign slide_lin_o = (window[255:0] & ~ins_mask) | (ins_data & ins_mask);

  // ---------------------------------------------------------------- mask counts, first index, iota prefix
  reg     [127:0] active;
  reg     [ 31:0] iota_bits;
  reg     [127:0] mask_word;
  reg     [127:0] slot_en;
  integer         j;
  integer         span;

  always @* begin
    iota_bits = 32'd0;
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
        iota_bits[4*j+lane] = mask_word[j] & slot_en[j] && (j < (8 >> sew_i));
      end
    end

    // Prefix count in element order, in log2(32) steps.
    for (j = 0; j < 32; j = j + 1) begin
      iota_prefix_o[6*j+:6] = (j == 0) ? 6'd0 : {5'd0, iota_bits[j-1]};
    end
    for (span = 1; span < 32; span = span << 1) begin
      for (j = 31; j >= 0; j = j - 1) begin
        if (j >= span) begin
          iota_prefix_o[6*j+:6] = iota_prefix_o[6*j+:6] + iota_prefix_o[6*(j-span)+:6];
        end
      end
    end
    iota_total_o = iota_prefix_o[6*31+:6] + {5'd0, iota_bits[31]};
  end

  wire unused_bits = ^{window[511:256], slot_en[127:8]};

endmodule
