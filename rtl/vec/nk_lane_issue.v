// ============================================================================
// nk_lane_issue.v : ALU and MAC queue entries formed at accept
// ============================================================================

module nk_lane_issue (
    alu_uop_i,
    alu_range_i,
    mac_uop_i,
    mac_range_i,
    v0_i,
    alu_entry_o,
    alu_need_o,
    alu_scalar_word_o,
    mac_entry_o,
    mac_need_o,
    mac_scalar_word_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lane_fn.vh"

  localparam AW = NK_VRF_ADDR_W;

  input wire [NK_LN_UOP_W-1:0] alu_uop_i;
  input wire [NK_LN_RANGE_W-1:0] alu_range_i;
  input wire [NK_LN_UOP_W-1:0] mac_uop_i;
  input wire [NK_LN_RANGE_W-1:0] mac_range_i;
  input wire [NK_LN_MASK_BITS-1:0] v0_i;
  output wire [NK_LN_AQ_W-1:0] alu_entry_o;
  output reg [2:0] alu_need_o;
  output wire [NK_LANE_W-1:0] alu_scalar_word_o;
  output wire [NK_LN_MQ_W-1:0] mac_entry_o;
  output wire [1:0] mac_need_o;
  output wire [NK_LANE_W-1:0] mac_scalar_word_o;

  // Eight bits of v0 from bit start up, zero past the top. The byte pair
  // that holds them is picked with a decoded index, which is far smaller
  // than a 128-bit shift.
  function automatic [7:0] v0_window;
    input [NK_LN_MIDX_W-1:0] start;
    input [NK_LN_MASK_BITS-1:0] mask;
    reg [15:0] pair;
    integer group;
    begin
      pair = 16'd0;
      for (group = 0; group < NK_LN_MASK_BITS / 8; group = group + 1) begin
        if (start[NK_LN_MIDX_W-1:3] == group[NK_LN_MIDX_W-4:0]) begin
          pair = pair | {
            (group == NK_LN_MASK_BITS / 8 - 1) ? 8'd0 : mask[8*group+8+:8], mask[8*group+:8]
          };
        end
      end
      v0_window = pair[{1'b0, start[2:0]}+:8];
    end
  endfunction

  // ==========================================================================
  // ALU
  // ==========================================================================

  wire [NK_LN_OP_W-1:0] alu_op = alu_uop_i[NK_LN_U_OP+:NK_LN_OP_W];
  wire [NK_SEW_W-1:0] alu_sew = alu_uop_i[NK_LN_U_SEW+:NK_SEW_W];
  wire [NK_LN_MIDX_W-1:0] alu_midx = alu_uop_i[NK_LN_U_MIDX+:NK_LN_MIDX_W];
  wire alu_vm = alu_uop_i[NK_LN_U_VM];
  wire alu_first = alu_uop_i[NK_LN_U_FIRST];
  wire [NK_LN_BOUND_W-1:0] alu_lo = alu_range_i[NK_LN_R_LO+:NK_LN_BOUND_W];
  wire [NK_LN_BOUND_W-1:0] alu_hi = alu_range_i[NK_LN_R_HI+:NK_LN_BOUND_W];

  wire alu_wide = (alu_op >= NK_ALU_WADDU) && (alu_op <= NK_ALU_WSUBW) ||
      (alu_op == NK_ALU_NSRL) || (alu_op == NK_ALU_NSRA) || (alu_op == NK_ALU_NCLIPU) ||
      (alu_op == NK_ALU_NCLIP) || (alu_op == NK_ALU_WREDSUMU) || (alu_op == NK_ALU_WREDSUM);
  wire alu_narrow = (alu_op == NK_ALU_NSRL) || (alu_op == NK_ALU_NSRA) ||
      (alu_op == NK_ALU_NCLIPU) || (alu_op == NK_ALU_NCLIP);
  wire alu_mask_out = (alu_op >= NK_ALU_SEQ) && (alu_op <= NK_ALU_SGT) ||
      (alu_op == NK_ALU_MADC) || (alu_op == NK_ALU_MSBC);
  wire alu_mlogic = (alu_op >= NK_ALU_MAND) && (alu_op <= NK_ALU_MXNOR);
  wire alu_red = (alu_op >= NK_ALU_REDSUM) && (alu_op <= NK_ALU_WREDSUM);
  wire alu_v0data = (alu_op == NK_ALU_ADC) || (alu_op == NK_ALU_SBC) || (alu_op == NK_ALU_MADC) ||
      (alu_op == NK_ALU_MSBC) || (alu_op == NK_ALU_MERGE);
  wire alu_no_a = (alu_op >= NK_ALU_ZEXT2) && (alu_op <= NK_ALU_SEXT8) || (alu_op == NK_ALU_ID);
  wire alu_no_b = (alu_op == NK_ALU_MV) || (alu_op == NK_ALU_ID);
  wire [NK_SEW_W-1:0] alu_ew = alu_wide ? alu_sew + 2'd1 : alu_sew;
  wire [6:0] alu_count = alu_mlogic ? 7'd64 : (7'd8 >> alu_ew);

  // ---------------------------------------------------------------- enables
  wire [63:0] alu_body = range_bits(alu_lo, alu_hi);
  wire [7:0] alu_v0 = v0_window(alu_midx, v0_i);
  wire [7:0] alu_en = alu_body[7:0] & ({8{alu_vm || alu_v0data}} | alu_v0);
  wire alu_full_body = (alu_lo == {NK_LN_BOUND_W{1'b0}}) && (alu_hi >= alu_count);

  // ---------------------------------------------------------------- operand needs
  // Bit 0 is vs1 or the scalar, bit 1 vs2, bit 2 the old destination.
  always @* begin
    alu_need_o[0] = !alu_no_a && (!alu_red || alu_first);
    alu_need_o[1] = !alu_no_b;
    if (alu_mask_out) begin
      alu_need_o[2] = alu_first;
    end else if (alu_narrow) begin
      alu_need_o[2] = alu_uop_i[NK_LN_U_LAST];
    end else if (alu_mlogic) begin
      alu_need_o[2] = 1'b1;
    end else if (alu_red) begin
      alu_need_o[2] = 1'b0;
    end else begin
      alu_need_o[2] = !alu_full_body || (!alu_vm && !alu_v0data);
    end
  end

  assign alu_entry_o[NK_LN_A_OP+:NK_LN_OP_W] = alu_op;
  assign alu_entry_o[NK_LN_A_SEW+:NK_SEW_W] = alu_sew;
  assign alu_entry_o[NK_LN_A_VXRM+:NK_VXRM_W] = alu_uop_i[NK_LN_U_VXRM+:NK_VXRM_W];
  assign alu_entry_o[NK_LN_A_VD+:AW] = alu_uop_i[NK_LN_U_VD+:AW];
  assign alu_entry_o[NK_LN_A_VM] = alu_vm;
  assign alu_entry_o[NK_LN_A_PART+:NK_LN_PART_W] = alu_uop_i[NK_LN_U_PART+:NK_LN_PART_W];
  assign alu_entry_o[NK_LN_A_FIRST] = alu_first;
  assign alu_entry_o[NK_LN_A_LAST] = alu_uop_i[NK_LN_U_LAST];
  assign alu_entry_o[NK_LN_A_MIDX+:NK_LN_MIDX_W] = alu_midx;
  assign alu_entry_o[NK_LN_A_EN+:8] = alu_en;
  assign alu_entry_o[NK_LN_A_V0+:8] = alu_v0;
  assign alu_entry_o[NK_LN_A_RANGE+:NK_LN_RANGE_W] = alu_range_i;

  assign alu_scalar_word_o = replicate(alu_uop_i[NK_LN_U_SCALAR+:64], alu_sew);

  // ==========================================================================
  // MAC
  // ==========================================================================

  wire [NK_LN_OP_W-1:0] mac_op = mac_uop_i[NK_LN_U_OP+:NK_LN_OP_W];
  wire [NK_SEW_W-1:0] mac_sew = mac_uop_i[NK_LN_U_SEW+:NK_SEW_W];
  wire [NK_LN_MIDX_W-1:0] mac_midx = mac_uop_i[NK_LN_U_MIDX+:NK_LN_MIDX_W];
  wire mac_vm = mac_uop_i[NK_LN_U_VM];
  wire [NK_LN_BOUND_W-1:0] mac_lo = mac_range_i[NK_LN_R_LO+:NK_LN_BOUND_W];
  wire [NK_LN_BOUND_W-1:0] mac_hi = mac_range_i[NK_LN_R_HI+:NK_LN_BOUND_W];
  wire mac_wide = (mac_op >= NK_MAC_WMULU) && (mac_op <= NK_MAC_WMACCUS);
  wire mac_acc = (mac_op >= NK_MAC_MACC) && (mac_op <= NK_MAC_NMSUB) ||
      (mac_op >= NK_MAC_WMACCU) && (mac_op <= NK_MAC_WMACCUS);
  wire [6:0] mac_count = 7'd8 >> mac_sew;

  // ---------------------------------------------------------------- enables
  wire [63:0] mac_body = range_bits(mac_lo, mac_hi);
  wire [7:0] mac_en = mac_body[7:0] & ({8{mac_vm}} | v0_window(mac_midx, v0_i));
  wire mac_full_body = (mac_lo == {NK_LN_BOUND_W{1'b0}}) && (mac_hi >= mac_count);

  // ---------------------------------------------------------------- operand needs
  // vs1 or the scalar and vs2 are always read. Bit 0 is the old destination
  // word, bit 1 its odd partner of a widening destination.
  wire mac_partial = !mac_full_body || !mac_vm;

  assign mac_need_o[0]                        = mac_acc || mac_partial;
  assign mac_need_o[1]                        = mac_wide && (mac_acc || mac_partial);

  assign mac_entry_o[NK_LN_M_OP+:NK_LN_OP_W]  = mac_op;
  assign mac_entry_o[NK_LN_M_SEW+:NK_SEW_W]   = mac_sew;
  assign mac_entry_o[NK_LN_M_VXRM+:NK_VXRM_W] = mac_uop_i[NK_LN_U_VXRM+:NK_VXRM_W];
  assign mac_entry_o[NK_LN_M_VD+:AW]          = mac_uop_i[NK_LN_U_VD+:AW];
  assign mac_entry_o[NK_LN_M_EN+:8]           = mac_en;

  assign mac_scalar_word_o                    = replicate(mac_uop_i[NK_LN_U_SCALAR+:64], mac_sew);

  wire unused_bits = ^{alu_body[63:8], mac_body[63:8], alu_uop_i[NK_LN_U_TAG+:NK_LN_TAG_W],
      alu_uop_i[NK_LN_U_VSTART+:NK_VSTART_W], alu_uop_i[NK_LN_U_VL+:NK_VL_W],
      alu_uop_i[NK_LN_U_VS1+:AW], alu_uop_i[NK_LN_U_VS2+:AW], alu_uop_i[NK_LN_U_ASCALAR],
      mac_uop_i[NK_LN_U_TAG+:NK_LN_TAG_W], mac_uop_i[NK_LN_U_PART+:NK_LN_PART_W],
      mac_uop_i[NK_LN_U_FIRST], mac_uop_i[NK_LN_U_LAST], mac_uop_i[NK_LN_U_VSTART+:NK_VSTART_W],
      mac_uop_i[NK_LN_U_VL+:NK_VL_W], mac_uop_i[NK_LN_U_VS1+:AW], mac_uop_i[NK_LN_U_VS2+:AW],
      mac_uop_i[NK_LN_U_ASCALAR]};

endmodule
