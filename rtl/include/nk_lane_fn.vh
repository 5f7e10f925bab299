// ============================================================================
// nk_lane_fn.vh : element helper functions of the lane datapath
// ============================================================================

  function automatic [63:0] slot_bits;
    input [7:0] en;
    input [1:0] width;
    integer idx;
    begin
      slot_bits = 0;
      for (idx = 0; idx < 8; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  slot_bits[8*idx+:8] = {8{en[idx]}};
          NK_SEW_16: slot_bits[8*idx+:8] = {8{en[idx>>1]}};
          NK_SEW_32: slot_bits[8*idx+:8] = {8{en[idx>>2]}};
          default:   slot_bits[8*idx+:8] = {8{en[0]}};
        endcase
      end
    end
  endfunction

  function automatic [7:0] slot_valid;
    input [1:0] width;
    begin
      slot_valid = 0;
      case (width)
        NK_SEW_8:  slot_valid = 8'hff;
        NK_SEW_16: slot_valid = 8'h0f;
        NK_SEW_32: slot_valid = 8'h03;
        default:   slot_valid = 8'h01;
      endcase
    end
  endfunction

  function automatic [63:0] replicate;
    input [63:0] value;
    input [1:0] width;
    begin
      replicate = 0;
      case (width)
        NK_SEW_8:  replicate = {8{value[7:0]}};
        NK_SEW_16: replicate = {4{value[15:0]}};
        NK_SEW_32: replicate = {2{value[31:0]}};
        default:   replicate = value;
      endcase
    end
  endfunction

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

  function automatic [7:0] popcount8;
    input [7:0] bits;
    integer idx;
    begin
      popcount8 = 8'd0;
      for (idx = 0; idx < 8; idx = idx + 1) begin
        popcount8 = popcount8 + {7'd0, bits[idx]};
      end
    end
  endfunction

  // Enable bits spread over two words at element width width.
  function automatic [127:0] wide_bits;
    input [7:0] en;
    input [1:0] width;
    integer idx;
    begin
      wide_bits = 0;
      for (idx = 0; idx < 16; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  wide_bits[8*idx+:8] = (idx < 8) ? {8{en[idx&7]}} : 8'd0;
          NK_SEW_16: wide_bits[8*idx+:8] = {8{en[idx>>1]}};
          NK_SEW_32: wide_bits[8*idx+:8] = {8{en[idx>>2]}};
          default:   wide_bits[8*idx+:8] = {8{en[idx>>3]}};
        endcase
      end
    end
  endfunction

  // Most significant bit of every element of two words at width width.
  function automatic [127:0] wide_msbs;
    input [1:0] width;
    integer idx;
    begin
      wide_msbs = 0;
      for (idx = 0; idx < 16; idx = idx + 1) begin
        case (width)
          NK_SEW_8:  wide_msbs[8*idx+7] = 1'b1;
          NK_SEW_16: wide_msbs[8*idx+7] = (idx % 2 == 1);
          NK_SEW_32: wide_msbs[8*idx+7] = (idx % 4 == 3);
          default:   wide_msbs[8*idx+7] = (idx % 8 == 7);
        endcase
      end
    end
  endfunction

  // Bit k is set when lo <= k < hi.
  function automatic [63:0] range_bits;
    input [6:0] lo;
    input [6:0] hi;
    integer idx;
    begin
      for (idx = 0; idx < 64; idx = idx + 1) begin
        range_bits[idx] = ({1'b0, lo} <= idx[7:0]) && ({1'b0, hi} > idx[7:0]);
      end
    end
  endfunction

