// ============================================================================
// nk_vseq_head.v : EEW record and decode of the queue head
// ============================================================================

module nk_vseq_head (
    clk_i,
    rst_ni,
    hd_unit_i,
    hd_cls_i,
    hd_op_i,
    hd_sew_i,
    hd_emul_i,
    hd_vd_i,
    hd_vs1_i,
    hd_vs2_i,
    hd_vm_i,
    hd_vs1_vec_i,
    hd_scalar_i,
    hd_ext_i,
    hd_vl_i,
    hd_vstart_i,
    hd_store_i,
    hd_mode_i,
    hd_go_i,
    rs_go_i,
    rs_need_o,
    rs_reg_o,
    rs_to_sew_o,
    rs_to_mask_o,
    rs_from_o,
    rs_from_mask_o,
    sd_o,
    lay_sew_o,
    nd_o,
    nb_o,
    u0_o,
    u1_o,
    dlo_o,
    dhi_o,
    alo_o,
    ahi_o,
    blo_o,
    bhi_o,
    endwr_o,
    off_o,
    lsu_layout_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  // ---------------------------------------------------------------- classes
  localparam [1:0] U_ALU = 2'd0;
  localparam [1:0] U_MAC = 2'd1;
  localparam [3:0] C_SINGLE = 4'd0;
  localparam [3:0] C_WIDEN = 4'd1;
  localparam [3:0] C_WMAC = 4'd2;
  localparam [3:0] C_NARROW = 4'd3;
  localparam [3:0] C_EXT = 4'd4;
  localparam [3:0] C_MASKOUT = 4'd5;
  localparam [3:0] C_MASKLOG = 4'd6;
  localparam [3:0] C_RED = 4'd7;
  localparam [3:0] C_XSCALAR = 4'd8;
  localparam [3:0] C_MVSX = 4'd9;
  localparam [3:0] C_WHOLE = 4'd10;
  localparam [3:0] C_MEM = 4'd11;
  localparam [3:0] C_WIDEW = 4'd12;
  localparam [3:0] C_WRED = 4'd14;
  localparam [3:0] C_XLOP = 4'd15;

  localparam SLIDE_UP = 5;
  localparam SLIDE_ONE = 6;
  localparam [2:0] MODE_MASK = 3'd1;
  localparam [2:0] MODE_WHOLE = 3'd2;

  // ---------------------------------------------------------------- layouts
  localparam [2:0] LAY_MASK = 3'd4;
  localparam [2:0] LAY_NONE = 3'd7;

  localparam PTR_W = 7;
  localparam GROUPS_W = 5;
  localparam OFF_W = 10;

  input wire clk_i;
  input wire rst_ni;
  input wire [1:0] hd_unit_i;
  input wire [3:0] hd_cls_i;
  input wire [6:0] hd_op_i;
  input wire [1:0] hd_sew_i;
  input wire [2:0] hd_emul_i;
  input wire [4:0] hd_vd_i;
  input wire [4:0] hd_vs1_i;
  input wire [4:0] hd_vs2_i;
  input wire hd_vm_i;
  input wire hd_vs1_vec_i;
  input wire [63:0] hd_scalar_i;
  input wire [1:0] hd_ext_i;
  input wire [NK_VL_W-1:0] hd_vl_i;
  input wire [NK_VSTART_W-1:0] hd_vstart_i;
  input wire hd_store_i;
  input wire [2:0] hd_mode_i;
  input wire hd_go_i;
  input wire rs_go_i;
  output reg rs_need_o;
  output reg [4:0] rs_reg_o;
  output wire [1:0] rs_to_sew_o;
  output wire rs_to_mask_o;
  output wire [1:0] rs_from_o;
  output wire rs_from_mask_o;
  output reg [1:0] sd_o;
  output wire [1:0] lay_sew_o;
  output reg [3:0] nd_o;
  output reg [3:0] nb_o;
  output reg [GROUPS_W-1:0] u0_o;
  output reg [GROUPS_W-1:0] u1_o;
  output reg [PTR_W-1:0] dlo_o;
  output reg [PTR_W-1:0] dhi_o;
  output reg [PTR_W-1:0] alo_o;
  output reg [PTR_W-1:0] ahi_o;
  output reg [PTR_W-1:0] blo_o;
  output reg [PTR_W-1:0] bhi_o;
  output reg endwr_o;
  output reg [OFF_W-1:0] off_o;
  output reg [8*3-1:0] lsu_layout_o;

  // rec_q holds the layout each register was last written in (LAY_NONE
  // after reset, when any layout may be assumed).
  reg [2:0] rec_q[0:NK_VREGS-1];

  reg [2:0] rs_to;
  reg [2:0] hd_lay_d;
  reg [2:0] hd_lay_b;
  reg [2:0] hd_lay_a;
  reg [3:0] hd_na;
  reg [1:0] hd_loop_s;
  reg [9:0] hd_lob;
  reg [9:0] hd_hib;
  reg hd_writes;
  reg hd_partial;
  reg [10:0] hd_full;
  reg in_b;
  reg in_a;
  reg in_d;
  reg in_m;
  reg hd_reads_d;

  function automatic [3:0] group_regs;
    input [2:0] emul;
    begin
      group_regs = emul[2] ? 4'd1 : (4'd1 << emul[1:0]);
    end
  endfunction

  // A register read at a layout other than its record is converted first,
  // and so is one that is written only in part.
  function automatic needs_conv;
    input [2:0] have;
    input [2:0] want;
    begin
      needs_conv = (have != want) && (have != LAY_NONE) && (want != LAY_NONE);
    end
  endfunction

  // a whole-register store unpacks each register in its recorded layout
  function automatic [2:0] lsu_lay;
    input [2:0] rec;
    begin
      lsu_lay = (rec == LAY_NONE) ? 3'd0 : rec;
    end
  endfunction

  function automatic in_group;
    input [4:0] r;
    input [4:0] first;
    input [3:0] count;
    begin
      in_group = ({1'b0, r} >= {1'b0, first}) && ({1'b0, r} < ({1'b0, first} + {2'd0, count}));
    end
  endfunction

  always @(*) begin : head_decode
    integer k;

    sd_o      = hd_sew_i;
    hd_lay_d  = {1'b0, hd_sew_i};
    hd_lay_b  = {1'b0, hd_sew_i};
    hd_lay_a  = {1'b0, hd_sew_i};
    nd_o      = group_regs(hd_emul_i);
    nb_o      = group_regs(hd_emul_i);
    hd_na     = group_regs(hd_emul_i);
    hd_loop_s = hd_sew_i;
    hd_writes = 1'b1;
    endwr_o   = 1'b0;
    off_o     = (hd_scalar_i[63:OFF_W-1] != 0) ? {OFF_W{1'b1}} : hd_scalar_i[OFF_W-1:0];
    if ((hd_cls_i == C_XLOP) && hd_op_i[SLIDE_ONE]) begin
      off_o = {{(OFF_W - 1) {1'b0}}, 1'b1};
    end

    case (hd_cls_i)
      C_WIDEN, C_WIDEW, C_WMAC: begin
        sd_o    = hd_sew_i + 1'b1;
        hd_lay_d = {1'b0, hd_sew_i + 1'b1};
        nb_o    = group_regs(hd_emul_i - 1'b1);
        hd_na    = nb_o;
        if (hd_cls_i == C_WIDEW) begin
          hd_lay_b = hd_lay_d;
          nb_o    = nd_o;
        end
        hd_loop_s = (hd_cls_i == C_WMAC) ? hd_sew_i : hd_sew_i + 1'b1;
      end
      C_NARROW: begin
        hd_lay_b = {1'b0, hd_sew_i + 1'b1};
        nb_o    = group_regs(hd_emul_i + 1'b1);
      end
      C_EXT: begin
        hd_lay_b = {1'b0, hd_sew_i - hd_ext_i};
        nb_o    = group_regs(hd_emul_i - {1'b0, hd_ext_i});
      end
      C_MASKOUT, C_MASKLOG: begin
        hd_lay_d = LAY_MASK;
        nd_o    = 4'd1;
        endwr_o = 1'b1;
        if (hd_cls_i == C_MASKLOG) begin
          hd_lay_b = LAY_MASK;
          hd_lay_a = LAY_MASK;
          nb_o    = 4'd1;
          hd_na    = 4'd1;
        end
      end
      C_RED, C_WRED: begin
        nd_o    = 4'd1;
        hd_na    = 4'd1;
        endwr_o = 1'b1;
        if (hd_cls_i == C_WRED) begin
          sd_o    = hd_sew_i + 1'b1;
          hd_lay_d = {1'b0, hd_sew_i + 1'b1};
          hd_lay_a = hd_lay_d;
        end
      end
      C_XSCALAR: begin
        hd_writes = 1'b0;
        hd_lay_b  = (hd_op_i[NK_XL_OP_W-1:0] == NK_XL_MVXS) ? {1'b0, hd_sew_i} : LAY_MASK;
        nb_o      = 4'd1;
      end
      C_MVSX: begin
        nd_o = 4'd1;
      end
      C_XLOP: begin
        if (hd_op_i[NK_XL_OP_W-1:0] != NK_XL_SLIDE) begin
          hd_lay_b = LAY_MASK;
          nb_o    = 4'd1;
          if (hd_op_i[NK_XL_OP_W-1:0] != NK_XL_IOTA) begin
            hd_lay_d = LAY_MASK;
            nd_o    = 4'd1;
            endwr_o = 1'b1;
          end
        end
      end
      C_WHOLE: begin
        hd_lay_b = rec_q[hd_vs2_i];
        hd_lay_d = rec_q[hd_vs2_i];
      end
      C_MEM: begin
        hd_writes = !hd_store_i;
        hd_lay_d  = (hd_mode_i == MODE_MASK) ? LAY_MASK : {1'b0, hd_sew_i};
        hd_lay_b  = hd_lay_d;
      end
      default: begin
      end
    endcase

    // words touched, from vstart and vl at the loop EEW
    hd_lob = {1'b0, hd_vstart_i} << hd_loop_s;
    hd_hib = hd_vl_i << hd_loop_s;
    if ((hd_cls_i == C_WHOLE) || ((hd_cls_i == C_MEM) && (hd_mode_i == MODE_WHOLE))) begin
      hd_hib = {nd_o, 6'd0};
    end
    u0_o = hd_lob[9:5];
    u1_o = (hd_hib > hd_lob) ? hd_hib[9:5] + {4'd0, hd_hib[4:0] != 5'd0} : u0_o;
    case (hd_cls_i)
      C_MASKLOG: begin
        u0_o = 5'd0;
        u1_o = (hd_vl_i > 10'd256) ? 5'd2 : 5'd1;
      end
      C_MVSX, C_XSCALAR: begin
        u0_o = 5'd0;
        u1_o = 5'd1;
      end
      C_XLOP: begin
        u0_o = 5'd0;
        if ((hd_op_i[NK_XL_OP_W-1:0] != NK_XL_SLIDE) && (hd_op_i[NK_XL_OP_W-1:0] != NK_XL_IOTA)) begin
          u1_o = (hd_vl_i != 0) ? 5'd1 : 5'd0;
        end
      end
      default: begin
      end
    endcase

    // hazard ranges in absolute words
    dlo_o = {1'b0, hd_vd_i, 1'b0};
    dhi_o = {1'b0, hd_vd_i, 1'b0} + {2'd0, nd_o, 1'b0};
    blo_o = {1'b0, hd_vs2_i, 1'b0};
    bhi_o = {1'b0, hd_vs2_i, 1'b0} + {2'd0, nb_o, 1'b0};
    alo_o = {1'b0, hd_vs1_i, 1'b0};
    ahi_o = hd_vs1_vec_i ? {1'b0, hd_vs1_i, 1'b0} + {2'd0, hd_na, 1'b0} : {1'b0, hd_vs1_i, 1'b0};
    if (hd_cls_i == C_MEM) begin
      blo_o = hd_store_i ? {1'b0, hd_vd_i, 1'b0} : 7'd0;
      bhi_o = hd_store_i ? dhi_o : 7'd0;
      alo_o = 7'd0;
      ahi_o = 7'd0;
    end
    // vid.v and the unmasked vmv.v.* carry vs2 = 0 without reading it
    if ((hd_cls_i == C_MVSX) || ((hd_cls_i == C_SINGLE) && (hd_unit_i == U_ALU)
        && ((hd_op_i == NK_ALU_ID) || (hd_op_i == NK_ALU_MV)))) begin
      blo_o = 7'd0;
      bhi_o = 7'd0;
      nb_o  = 4'd0;
    end
    if (!hd_writes) begin
      dhi_o = dlo_o;
    end

    // Partial writes keep old elements, which need the new layout first; a
    // slide up leaves the elements below its offset alone.
    hd_full = (11'd64 >> sd_o) << (hd_emul_i[2] ? 2'd0 : hd_emul_i[1:0]);
    hd_partial = !hd_vm_i || (hd_vstart_i != 0) || ({1'b0, hd_vl_i} != hd_full) || hd_emul_i[2]
              || (hd_cls_i == C_MVSX) || (hd_cls_i == C_RED) || (hd_cls_i == C_WRED)
              || (hd_lay_d == LAY_MASK)
              || ((hd_cls_i == C_XLOP) && (hd_op_i[NK_XL_OP_W-1:0] == NK_XL_SLIDE) && hd_op_i[SLIDE_UP]
                  && !hd_op_i[SLIDE_ONE] && (off_o != {OFF_W{1'b0}}));
    if ((hd_cls_i == C_WHOLE) || ((hd_cls_i == C_MEM) && (hd_mode_i == MODE_WHOLE))) begin
      hd_partial = hd_vstart_i != 0;
    end

    // multiply-accumulate forms read the old destination
    hd_reads_d = (hd_unit_i == U_MAC)
              && (((hd_cls_i == C_SINGLE) && (hd_op_i >= NK_MAC_MACC) && (hd_op_i <= NK_MAC_NMSUB))
                  || ((hd_cls_i == C_WMAC) && (hd_op_i >= NK_MAC_WMACCU)));

    // First register that needs a conversion. A register that is read as
    // well is only ever converted to its read layout, and v0 read as data
    // by a masked instruction keeps its data layout.
    rs_need_o = 1'b0;
    rs_reg_o = 5'd0;
    rs_to = 3'd0;
    for (k = NK_VREGS - 1; k >= 0; k = k - 1) begin
      in_b = in_group(k[4:0], hd_vs2_i, nb_o) && (hd_cls_i != C_MVSX);
      if (hd_cls_i == C_MEM) begin
        in_b = hd_store_i && (hd_mode_i != MODE_WHOLE) && in_group(k[4:0], hd_vd_i, nd_o);
      end
      if (hd_cls_i == C_WHOLE) begin
        in_b = 1'b0;
      end
      in_a = hd_vs1_vec_i && in_group(k[4:0], hd_vs1_i, hd_na);
      in_d = hd_writes && (hd_partial || hd_reads_d) && in_group(k[4:0], hd_vd_i, nd_o)
          && (hd_cls_i != C_WHOLE);
      in_m = !hd_vm_i && (k == 0);
      if (in_d && !in_a && !in_b && needs_conv(rec_q[k], hd_lay_d)) begin
        rs_need_o = 1'b1;
        rs_reg_o = k[4:0];
        rs_to = hd_lay_d;
      end
      if (in_m && !in_a && !in_b && needs_conv(rec_q[k], LAY_MASK)) begin
        rs_need_o = 1'b1;
        rs_reg_o = k[4:0];
        rs_to = LAY_MASK;
      end
      if (in_a && needs_conv(rec_q[k], hd_lay_a)) begin
        rs_need_o = 1'b1;
        rs_reg_o = k[4:0];
        rs_to = hd_lay_a;
      end
      if (in_b && needs_conv(rec_q[k], hd_lay_b)) begin
        rs_need_o = 1'b1;
        rs_reg_o = k[4:0];
        rs_to = hd_lay_b;
      end
    end

    // a whole-register store unpacks each register in its recorded layout
    for (k = 0; k < 8; k = k + 1) begin
      lsu_layout_o[3*k+:3] = (hd_store_i && (hd_mode_i == MODE_WHOLE)) ?
          lsu_lay(rec_q[hd_vd_i+k[4:0]]) : hd_lay_d;
    end
  end

  assign rs_from_o   = rec_q[rs_reg_o][1:0];
  assign rs_from_mask_o = rec_q[rs_reg_o] == LAY_MASK;
  assign rs_to_sew_o = rs_to[1:0];
  assign rs_to_mask_o = rs_to == LAY_MASK;
  assign lay_sew_o   = hd_lay_d[1:0];

  // ==========================================================================
  // Record updates
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin : record_state
    integer k;

    if (!rst_ni) begin
      for (k = 0; k < NK_VREGS; k = k + 1) begin
        rec_q[k] <= LAY_NONE;
      end
    end else begin
      if (rs_go_i) begin
        rec_q[rs_reg_o] <= rs_to;
      end
      if (hd_go_i) begin
        for (k = 0; k < NK_VREGS; k = k + 1) begin
          if (hd_writes && in_group(k[4:0], hd_vd_i, nd_o)) begin
            rec_q[k] <= (hd_cls_i == C_WHOLE) ? rec_q[hd_vs2_i+(k[4:0]-hd_vd_i)] : hd_lay_d;
          end
        end
      end
    end
  end

endmodule
