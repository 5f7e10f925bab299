// ============================================================================
// nk_vseq_issue.v : vector scoreboard, chaining and unit sequencers
// ============================================================================

module nk_vseq_issue (
    clk_i,
    rst_ni,
    hd_valid_i,
    hd_ready_o,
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
    hd_ascalar_i,
    hd_scalar_i,
    hd_ext_i,
    hd_vl_i,
    hd_vstart_i,
    hd_vxrm_i,
    hd_store_i,
    hd_mode_i,
    idle_o,
    sr_valid_o,
    sr_rd_o,
    sr_data_o,
    sr_ready_i,
    lx_valid_o,
    lx_ready_i,
    lx_slot_o,
    lx_vreg_o,
    lx_vm_o,
    lx_layout_o,
    lx_avail_o,
    lx_prog_i,
    lx_done_i,
    alu_valid_o,
    alu_ready_i,
    alu_uop_o,
    mac_valid_o,
    mac_ready_i,
    mac_uop_o,
    xl_valid_o,
    xl_ready_i,
    xl_uop_o,
    alu_done_i,
    mac_done_i,
    xl_done_i,
    xl_done_data_i
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  // ---------------------------------------------------------------- units
  localparam [1:0] U_XL = 2'd2;
  localparam [1:0] U_LSU = 2'd3;
  localparam PORTS = 3;
  localparam P_XL = 2;

  // ---------------------------------------------------------------- classes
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
  localparam [3:0] C_RESHUF = 4'd13;
  localparam [3:0] C_WRED = 4'd14;
  localparam [3:0] C_XLOP = 4'd15;

  // slide variants in the op field
  localparam SLIDE_UP = 5;
  localparam SLIDE_ONE = 6;


  // ---------------------------------------------------------------- layouts

  // ---------------------------------------------------------------- slots
  localparam SLOTS = 8;
  localparam SL_W = 3;
  localparam PTR_W = 7;
  localparam DF_DEPTH = 8;
  localparam DF_W = 3;
  localparam GROUPS_W = 5;
  localparam OFF_W = 10;

  input wire clk_i;
  input wire rst_ni;
  input wire hd_valid_i;
  output wire hd_ready_o;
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
  input wire hd_ascalar_i;
  input wire [63:0] hd_scalar_i;
  input wire [1:0] hd_ext_i;
  input wire [NK_VL_W-1:0] hd_vl_i;
  input wire [NK_VSTART_W-1:0] hd_vstart_i;
  input wire [1:0] hd_vxrm_i;
  input wire hd_store_i;
  input wire [2:0] hd_mode_i;
  output wire idle_o;
  output reg sr_valid_o;
  output reg [4:0] sr_rd_o;
  output reg [63:0] sr_data_o;
  input wire sr_ready_i;
  output reg lx_valid_o;
  input wire lx_ready_i;
  output wire lx_slot_o;
  output reg [4:0] lx_vreg_o;
  output reg lx_vm_o;
  output reg [8*3-1:0] lx_layout_o;
  output reg [2*GROUPS_W-1:0] lx_avail_o;
  input wire [2*GROUPS_W-1:0] lx_prog_i;
  input wire [1:0] lx_done_i;
  output reg alu_valid_o;
  input wire alu_ready_i;
  output reg [NK_LN_UOP_W-1:0] alu_uop_o;
  output reg mac_valid_o;
  input wire mac_ready_i;
  output reg [NK_LN_UOP_W-1:0] mac_uop_o;
  output reg xl_valid_o;
  input wire xl_ready_i;
  output reg [NK_XL_UOP_W-1:0] xl_uop_o;
  input wire alu_done_i;
  input wire mac_done_i;
  input wire xl_done_i;
  input wire [63:0] xl_done_data_i;


  // ==========================================================================
  // Slot state
  // ==========================================================================

  // Slots 2u and 2u + 1 belong to unit u. One of them issues while the other
  // may still wait for the dones of the previous instruction.
  reg [SLOTS-1:0] sl_valid_q;
  reg [SLOTS-1:0] sl_issued_q;
  reg [SLOTS-1:0] sl_tail_q;
  reg [SLOTS-1:0] sl_v0_q;
  reg [SLOTS-1:0] sl_endwr_q;
  reg [SLOTS-1:0] sl_started_q;
  reg [SLOTS-1:0] sl_part_q;
  reg [SLOTS-1:0] sl_store_q;
  reg [SLOTS-1:0] sl_vm_q;
  reg [SLOTS-1:0] sl_vs1_vec_q;
  reg [SLOTS-1:0] sl_ascalar_q;
  reg [SLOTS-1:0] sl_older_q[0:SLOTS-1];
  reg [3:0] sl_cls_q[0:SLOTS-1];
  reg [4:0] sl_out_q[0:SLOTS-1];
  reg [GROUPS_W-1:0] sl_u_q[0:SLOTS-1];
  reg [GROUPS_W-1:0] sl_uend_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_dlo_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_dhi_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_wr_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_alo_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_ahi_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_ard_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_blo_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_bhi_q[0:SLOTS-1];
  reg [PTR_W-1:0] sl_brd_q[0:SLOTS-1];

  // payload
  reg [6:0] sl_op_q[0:SLOTS-1];
  reg [1:0] sl_sew_q[0:SLOTS-1];
  reg [1:0] sl_sew_to_q[0:SLOTS-1];
  reg [4:0] sl_vd_q[0:SLOTS-1];
  reg [4:0] sl_vs1_q[0:SLOTS-1];
  reg [4:0] sl_vs2_q[0:SLOTS-1];
  reg [63:0] sl_scalar_q[0:SLOTS-1];
  reg [1:0] sl_ext_q[0:SLOTS-1];
  reg [NK_VL_W-1:0] sl_vl_q[0:SLOTS-1];
  reg [NK_VSTART_W-1:0] sl_vstart_q[0:SLOTS-1];
  reg [1:0] sl_vxrm_q[0:SLOTS-1];
  reg [OFF_W-1:0] sl_off_q[0:SLOTS-1];
  reg [GROUPS_W-1:0] sl_nw_q[0:SLOTS-1];
  reg [SLOTS-1:0] sl_mask_from_q;
  reg [SLOTS-1:0] sl_mask_to_q;

  assign idle_o = (sl_valid_q == {SLOTS{1'b0}}) && !hd_valid_i;

  // ==========================================================================
  // Hazard test
  // ==========================================================================

  // A word is blocked for slot s when an older slot still has to write it,
  // or, for a write, still has to read it. Pointers only grow, so a view
  // that is a cycle old is always safe.
  function automatic word_blocked;
    input [SL_W-1:0] s;
    input [PTR_W-1:0] w;
    input is_write;
    integer i;
    begin
      word_blocked = 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (sl_valid_q[i] && sl_older_q[s][i]) begin
          if ((w >= sl_dlo_q[i]) && (w < sl_dhi_q[i]) && (w >= sl_wr_q[i])) begin
            word_blocked = 1'b1;
          end
          if (is_write && (w >= sl_alo_q[i]) && (w < sl_ahi_q[i]) && (w >= sl_ard_q[i])) begin
            word_blocked = 1'b1;
          end
          if (is_write && (w >= sl_blo_q[i]) && (w < sl_bhi_q[i]) && (w >= sl_brd_q[i])) begin
            word_blocked = 1'b1;
          end
          if (is_write && (w < 7'd2) && sl_v0_q[i]) begin
            word_blocked = 1'b1;
          end
        end
      end
    end
  endfunction

  function automatic [PTR_W-1:0] base_word;
    input [4:0] vreg;
    input [GROUPS_W-1:0] offset;
    begin
      base_word = {vreg, 1'b0} + {2'd0, offset};
    end
  endfunction

  // ==========================================================================
  // Issuing slot of each port
  // ==========================================================================

  // The ALU port also carries the accumulation steps of reductions, and the
  // cross-lane port their final step, which takes priority once every
  // accumulation step is done.
  reg [SL_W-1:0] cur[0:PORTS-1];
  reg [PORTS-1:0] cur_any;
  reg tail_any;
  reg [SL_W-1:0] tail_slot;

  always @(*) begin : port_slots
    integer k;
    integer j;

    for (k = 0; k < PORTS; k = k + 1) begin
      cur[k]     = {SL_W{1'b0}};
      cur_any[k] = 1'b0;
      for (j = SLOTS - 1; j >= 0; j = j - 1) begin
        if ((j / 2 == k) && sl_valid_q[j] && !sl_issued_q[j] && !sl_tail_q[j]) begin
          cur[k]     = j[SL_W-1:0];
          cur_any[k] = 1'b1;
        end
      end
    end
    tail_any  = 1'b0;
    tail_slot = {SL_W{1'b0}};
    for (j = 1; j >= 0; j = j - 1) begin
      if (sl_valid_q[j] && sl_tail_q[j] && (sl_out_q[j] == 5'd0)) begin
        tail_any  = 1'b1;
        tail_slot = j[SL_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Micro-operation of each port
  // ==========================================================================

  reg [PTR_W-1:0] uo_d[0:PORTS-1];
  reg [PTR_W-1:0] uo_a[0:PORTS-1];
  reg [PTR_W-1:0] uo_b[0:PORTS-1];
  reg [PORTS-1:0] uo_d2;
  reg [PORTS-1:0] uo_rd_a;
  reg [PORTS-1:0] uo_rd_b;
  reg [PORTS-1:0] uo_rd_b2;
  reg [PORTS-1:0] uo_wr;
  reg [PORTS-1:0] uo_last;
  reg [PORTS-1:0] uo_step;
  reg [PORTS-1:0] uo_first;
  reg [PORTS-1:0] uo_mlast;
  reg [PORTS-1:0] uo_s1v;
  reg [PORTS-1:0] uo_s2v;
  reg [PORTS-1:0] uo_ins;
  reg [NK_LN_MIDX_W-1:0] uo_midx[0:PORTS-1];
  reg [2:0] uo_part[0:PORTS-1];
  reg [NK_XL_SHIFT_W-1:0] uo_shift[0:PORTS-1];
  reg [NK_XL_SHIFT_W-1:0] uo_ins_pos[0:PORTS-1];
  reg [NK_VSTART_W-1:0] uo_vstart[0:PORTS-1];
  reg [PTR_W-1:0] uo_nwr[0:PORTS-1];
  reg [PTR_W-1:0] uo_nard[0:PORTS-1];
  reg [PTR_W-1:0] uo_nbrd[0:PORTS-1];
  reg [PORTS-1:0] uo_ok;

  reg [SL_W-1:0] c;
  reg [SL_W-1:0] c2;
  reg [SL_W-1:0] c3;
  reg [GROUPS_W-1:0] cu;
  reg [GROUPS_W-1:0] cu_next;
  reg [1:0] cs;
  reg [2:0] per_word;
  reg [6:0] mask_run;
  reg [OFF_W-1:0] sl_qw;
  reg [GROUPS_W-1:0] sl_q;
  reg [NK_VL_W-1:0] last_group;
  reg [GROUPS_W-1:0] sl_r;
  reg [GROUPS_W-1:0] sl_e;
  reg [GROUPS_W:0] src_a;
  reg [GROUPS_W:0] src_b;
  reg [NK_VL_W-1:0] last_elem;

  always @(*) begin : port_uops
    integer k;

    for (k = 0; k < PORTS; k = k + 1) begin
      c             = cur[k];
      cu            = sl_u_q[c];
      cu_next       = cu + 1'b1;
      cs            = sl_sew_q[c];
      per_word      = 3'd3 - {1'b0, cs};
      uo_d[k]       = base_word(sl_vd_q[c], cu);
      uo_a[k]       = base_word(sl_vs1_q[c], cu);
      uo_b[k]       = base_word(sl_vs2_q[c], cu);
      uo_d2[k]      = 1'b0;
      uo_rd_a[k]    = sl_vs1_vec_q[c];
      uo_rd_b[k]    = 1'b1;
      uo_rd_b2[k]   = 1'b0;
      uo_wr[k]      = 1'b1;
      uo_first[k]   = 1'b1;
      uo_mlast[k]   = 1'b1;
      uo_s1v[k]     = 1'b1;
      uo_s2v[k]     = 1'b1;
      uo_ins[k]     = 1'b0;
      uo_part[k]    = 3'd0;
      uo_shift[k]   = {NK_XL_SHIFT_W{1'b0}};
      uo_ins_pos[k] = {NK_XL_SHIFT_W{1'b0}};
      uo_vstart[k]  = sl_vstart_q[c];
      uo_midx[k]    = {2'd0, cu} << per_word;
      uo_last[k]    = cu_next >= sl_uend_q[c];
      uo_step[k]    = 1'b1;
      uo_nwr[k]     = uo_d[k] + 1'b1;
      uo_nard[k]    = uo_a[k] + 1'b1;
      uo_nbrd[k]    = uo_b[k] + 1'b1;
      sl_qw         = sl_off_q[c] >> (3'd5 - {1'b0, cs});
      sl_q          = (sl_qw[OFF_W-1:GROUPS_W] != 0) ? {GROUPS_W{1'b1}} : sl_qw[GROUPS_W-1:0];
      sl_r          = sl_off_q[c][GROUPS_W-1:0] & ((5'd1 << (3'd5 - {1'b0, cs})) - 1'b1);
      sl_e          = 5'd0;
      src_a         = {1'b0, cu};
      src_b         = {1'b0, cu};
      last_elem     = sl_vl_q[c] - 1'b1;
      last_group    = {NK_VL_W{1'b0}};
      mask_run      = 7'd0;

      case (sl_cls_q[c])
        C_WIDEN, C_WIDEW: begin
          uo_a[k]    = base_word(sl_vs1_q[c], cu >> 1);
          uo_part[k] = {2'd0, cu[0]};
          uo_midx[k] = {2'd0, cu} << (per_word - 1'b1);
          uo_nard[k] = base_word(sl_vs1_q[c], cu_next >> 1);
          if (sl_cls_q[c] == C_WIDEN) begin
            uo_b[k]    = base_word(sl_vs2_q[c], cu >> 1);
            uo_nbrd[k] = base_word(sl_vs2_q[c], cu_next >> 1);
          end
        end
        C_WMAC: begin
          uo_d[k]   = base_word(sl_vd_q[c], {cu[GROUPS_W-2:0], 1'b0});
          uo_d2[k]  = 1'b1;
          uo_nwr[k] = uo_d[k] + 7'd2;
        end
        C_NARROW: begin
          uo_b[k]     = base_word(sl_vs2_q[c], {cu[GROUPS_W-2:0], sl_part_q[c]});
          uo_part[k]  = {2'd0, sl_part_q[c]};
          uo_first[k] = !sl_part_q[c];
          uo_mlast[k] = sl_part_q[c];
          uo_midx[k]  = ({2'd0, cu} << per_word) + ({6'd0, sl_part_q[c]} << (per_word - 1'b1));
          uo_last[k]  = uo_last[k] && sl_part_q[c];
          uo_step[k]  = sl_part_q[c];
          uo_nwr[k]   = sl_part_q[c] ? uo_d[k] + 1'b1 : uo_d[k];
          uo_nard[k]  = sl_part_q[c] ? uo_a[k] + 1'b1 : uo_a[k];
          uo_nbrd[k]  = uo_b[k] + 1'b1;
        end
        C_EXT: begin
          uo_b[k]    = base_word(sl_vs2_q[c], cu >> sl_ext_q[c]);
          uo_part[k] = cu[2:0] & ((3'd1 << sl_ext_q[c]) - 1'b1);
          uo_nbrd[k] = base_word(sl_vs2_q[c], cu_next >> sl_ext_q[c]);
        end
        C_MASKOUT: begin
          // one mask word takes 2^(3 + SEW code) micro-operations
          mask_run    = (7'd1 << (3'd3 + {1'b0, cs})) - 1'b1;
          uo_d[k]     = base_word(sl_vd_q[c], cu >> (3'd3 + {1'b0, cs}));
          uo_first[k] = ({2'd0, cu} & mask_run) == 7'd0;
          uo_mlast[k] = uo_last[k] || (({2'd0, cu_next} & mask_run) == 7'd0);
          uo_nwr[k]   = sl_dhi_q[c];
        end
        C_MASKLOG: begin
          uo_midx[k] = {cu[0], 6'd0};
        end
        C_RED, C_WRED: begin
          // accumulation steps on the ALU; vs1 element 0 seeds the first
          uo_wr[k]    = 1'b0;
          uo_a[k]     = {1'b0, sl_vs1_q[c], 1'b0};
          uo_nard[k]  = sl_ahi_q[c];
          uo_first[k] = (cu == sl_u_q[c]) && !sl_started_q[c];
          if (sl_cls_q[c] == C_WRED) begin
            uo_part[k]  = {2'd0, sl_part_q[c]};
            uo_midx[k]  = ({2'd0, cu} << per_word) + ({6'd0, sl_part_q[c]} << (per_word - 1'b1));
            uo_first[k] = uo_first[k] && !sl_part_q[c];
            uo_last[k]  = uo_last[k] && sl_part_q[c];
            uo_step[k]  = sl_part_q[c];
            uo_nbrd[k]  = sl_part_q[c] ? uo_b[k] + 1'b1 : uo_b[k];
          end
          uo_mlast[k] = uo_last[k];
          uo_nwr[k]   = sl_dlo_q[c];
        end
        C_XSCALAR: begin
          uo_wr[k]    = 1'b0;
          uo_b[k]     = {1'b0, sl_vs2_q[c], 1'b0};
          uo_rd_b2[k] = sl_op_q[c][NK_XL_OP_W-1:0] != NK_XL_MVXS;
          uo_nbrd[k]  = sl_bhi_q[c];
        end
        C_MVSX: begin
          uo_rd_b[k] = 1'b0;
        end
        C_SINGLE: begin
          uo_rd_b[k] = !((k == 0) && ((sl_op_q[c] == NK_ALU_ID) || (sl_op_q[c] == NK_ALU_MV)));
        end
        C_RESHUF: begin
          uo_a[k] = uo_d[k];
          uo_b[k] = uo_d[k];
        end
        C_XLOP: begin
          if (sl_op_q[c][NK_XL_OP_W-1:0] != NK_XL_SLIDE) begin
            // viota and the set-before-first family read both mask words
            uo_b[k]     = {1'b0, sl_vs2_q[c], 1'b0};
            uo_rd_b2[k] = 1'b1;
            uo_nbrd[k]  = uo_last[k] ? sl_bhi_q[c] : sl_blo_q[c];
            uo_d2[k]    = sl_op_q[c][NK_XL_OP_W-1:0] != NK_XL_IOTA;
            uo_nwr[k]   = uo_d2[k] ? sl_dhi_q[c] : uo_d[k] + 1'b1;
          end else begin
            // source words of destination group cu for offset q groups plus r
            sl_e = 5'd1 << (3'd5 - {1'b0, cs});
            if (!sl_op_q[c][SLIDE_UP]) begin
              src_a       = {1'b0, cu} + {1'b0, sl_q};
              src_b       = src_a + 1'b1;
              uo_shift[k] = sl_r;
            end else if (sl_r == 5'd0) begin
              src_a       = {1'b0, cu} - {1'b0, sl_q};
              src_b       = src_a;
              uo_shift[k] = 5'd0;
            end else begin
              src_a       = {1'b0, cu} - {1'b0, sl_q} - 1'b1;
              src_b       = src_a + 1'b1;
              uo_shift[k] = sl_e - sl_r;
            end
            uo_s1v[k] = !src_a[GROUPS_W] && (src_a[GROUPS_W-1:0] < sl_nw_q[c]);
            uo_s2v[k]   = !src_b[GROUPS_W] && (src_b[GROUPS_W-1:0] < sl_nw_q[c])
                     && !(sl_op_q[c][SLIDE_UP] && (sl_r == 5'd0));
            uo_a[k] = base_word(sl_vs2_q[c], src_a[GROUPS_W-1:0]);
            uo_b[k] = base_word(sl_vs2_q[c], src_b[GROUPS_W-1:0]);
            uo_rd_a[k] = uo_s1v[k];
            uo_rd_b[k] = uo_s2v[k];
            uo_nard[k] = sl_alo_q[c];
            uo_nbrd[k] = uo_s2v[k] ? uo_b[k] + 1'b1 : (uo_s1v[k] ? uo_a[k] + 1'b1 : sl_brd_q[c]);
            if (sl_op_q[c][SLIDE_UP] && !sl_op_q[c][SLIDE_ONE]
              && ({{(NK_VSTART_W - OFF_W + 1) {1'b0}}, sl_off_q[c][OFF_W-2:0]} > sl_vstart_q[c])) begin
              uo_vstart[k] = sl_off_q[c][NK_VSTART_W-1:0];
            end
            if (sl_op_q[c][SLIDE_ONE]) begin
              last_group    = last_elem >> (3'd5 - {1'b0, cs});
              uo_ins[k]     = sl_op_q[c][SLIDE_UP] ? (cu == 5'd0) : ({5'd0, cu} == last_group);
              uo_ins_pos[k] = sl_op_q[c][SLIDE_UP] ? 5'd0 : last_elem[4:0] & (sl_e - 1'b1);
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // hazard verdict of each port's micro-operation
  always @(*) begin : port_hazards
    integer k;

    for (k = 0; k < PORTS; k = k + 1) begin
      c2       = cur[k];
      uo_ok[k] = !word_blocked(c2, uo_d[k], uo_wr[k]);
      if (uo_d2[k]) begin
        uo_ok[k] = uo_ok[k] && !word_blocked(c2, uo_d[k] + 1'b1, 1'b1);
      end
      if (uo_rd_a[k]) begin
        uo_ok[k] = uo_ok[k] && !word_blocked(c2, uo_a[k], 1'b0);
      end
      if (uo_rd_b[k]) begin
        uo_ok[k] = uo_ok[k] && !word_blocked(c2, uo_b[k], 1'b0);
      end
      if (uo_rd_b2[k]) begin
        uo_ok[k] = uo_ok[k] && !word_blocked(c2, uo_b[k] + 1'b1, 1'b0);
      end
      if (!sl_vm_q[c2]) begin
        uo_ok[k] = uo_ok[k] && !word_blocked(c2, 7'd0, 1'b0) && !word_blocked(c2, 7'd1, 1'b0);
      end
    end
  end

  // ==========================================================================
  // Issue ports
  // ==========================================================================

  // A done FIFO per port records, in issue order, the slot of each
  // micro-operation and the pointers that its done makes true.
  reg [SL_W-1:0] df_slot_q[0:PORTS-1][0:DF_DEPTH-1];
  reg [PTR_W-1:0] df_wr_q[0:PORTS-1][0:DF_DEPTH-1];
  reg [PTR_W-1:0] df_ard_q[0:PORTS-1][0:DF_DEPTH-1];
  reg [PTR_W-1:0] df_brd_q[0:PORTS-1][0:DF_DEPTH-1];
  reg [DF_DEPTH-1:0] df_last_q[0:PORTS-1];
  reg [DF_W-1:0] df_rd_q[0:PORTS-1];
  reg [DF_W-1:0] df_wp_q[0:PORTS-1];
  reg [DF_W:0] df_cnt_q[0:PORTS-1];

  reg [SL_W-1:0] out_slot_q[0:PORTS-1];
  reg [PTR_W-1:0] out_wr_q[0:PORTS-1];
  reg [PTR_W-1:0] out_ard_q[0:PORTS-1];
  reg [PTR_W-1:0] out_brd_q[0:PORTS-1];
  reg [PORTS-1:0] out_last_q;

  reg [PORTS-1:0] port_free;
  reg [PORTS-1:0] port_take;
  reg [PORTS-1:0] port_done;
  reg [PORTS-1:0] go;
  reg tail_go;
  reg sr_busy_q;

  always @(*) begin : port_issue
    integer k;

    port_take[0] = alu_valid_o && alu_ready_i;
    port_take[1] = mac_valid_o && mac_ready_i;
    port_take[2] = xl_valid_o && xl_ready_i;
    port_done[0] = alu_done_i;
    port_done[1] = mac_done_i;
    port_done[2] = xl_done_i;
    port_free[0] = !alu_valid_o || alu_ready_i;
    port_free[1] = !mac_valid_o || mac_ready_i;
    port_free[2] = !xl_valid_o || xl_ready_i;
    for (k = 0; k < PORTS; k = k + 1) begin
      go[k] = cur_any[k] && port_free[k] && uo_ok[k] && (df_cnt_q[k] < (DF_DEPTH - 1));
    end
    tail_go = tail_any && port_free[P_XL] && (df_cnt_q[P_XL] < (DF_DEPTH - 1)) &&
        !word_blocked(tail_slot, {1'b0, sl_vd_q[tail_slot], 1'b0}, 1'b1);
    if (tail_go || ((sl_cls_q[cur[P_XL]] == C_XSCALAR) && (sr_valid_o || sr_busy_q))) begin
      go[P_XL] = 1'b0;
    end
  end

  // ---------------------------------------------------------------- micro-operation formats
  reg [NK_LN_UOP_W-1:0] lane_uop[0:1];
  reg [NK_XL_UOP_W-1:0] xuop;
  reg [NK_XL_UOP_W-1:0] tuop;

  always @(*) begin : uop_formats
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      c3                                       = cur[k];
      lane_uop[k]                              = {NK_LN_UOP_W{1'b0}};
      lane_uop[k][NK_LN_U_SCALAR+:64]          = sl_scalar_q[c3];
      lane_uop[k][NK_LN_U_OP+:NK_LN_OP_W]      = sl_op_q[c3];
      lane_uop[k][NK_LN_U_SEW+:NK_SEW_W]       = sl_sew_q[c3];
      lane_uop[k][NK_LN_U_VXRM+:NK_VXRM_W]     = sl_vxrm_q[c3];
      lane_uop[k][NK_LN_U_TAG+:NK_LN_TAG_W]    = c3[NK_LN_TAG_W-1:0];
      lane_uop[k][NK_LN_U_VD+:NK_VRF_ADDR_W]   = uo_d[k][NK_VRF_ADDR_W-1:0];
      lane_uop[k][NK_LN_U_VS1+:NK_VRF_ADDR_W]  = uo_a[k][NK_VRF_ADDR_W-1:0];
      lane_uop[k][NK_LN_U_VS2+:NK_VRF_ADDR_W]  = uo_b[k][NK_VRF_ADDR_W-1:0];
      lane_uop[k][NK_LN_U_ASCALAR]             = sl_ascalar_q[c3];
      lane_uop[k][NK_LN_U_VM]                  = sl_vm_q[c3];
      lane_uop[k][NK_LN_U_PART+:NK_LN_PART_W]  = uo_part[k];
      lane_uop[k][NK_LN_U_FIRST]               = uo_first[k] || !sl_started_q[c3];
      lane_uop[k][NK_LN_U_LAST]                = uo_mlast[k];
      lane_uop[k][NK_LN_U_MIDX+:NK_LN_MIDX_W]  = uo_midx[k];
      lane_uop[k][NK_LN_U_VSTART+:NK_VSTART_W] = uo_vstart[k];
      lane_uop[k][NK_LN_U_VL+:NK_VL_W]         = sl_vl_q[c3];
    end

    c3 = cur[P_XL];
    xuop = {NK_XL_UOP_W{1'b0}};
    xuop[NK_XL_U_SCALAR+:64] = sl_scalar_q[c3];
    xuop[NK_XL_U_OP+:NK_XL_OP_W] = sl_op_q[c3][NK_XL_OP_W-1:0];
    xuop[NK_XL_U_SEW+:NK_SEW_W] = sl_sew_q[c3];
    xuop[NK_XL_U_SEW_TO+:NK_SEW_W] = sl_sew_to_q[c3];
    xuop[NK_XL_U_TAG+:NK_LN_TAG_W] = c3[NK_LN_TAG_W-1:0];
    xuop[NK_XL_U_VD+:NK_VRF_ADDR_W] = uo_d[P_XL][NK_VRF_ADDR_W-1:0];
    xuop[NK_XL_U_VS1+:NK_VRF_ADDR_W] = uo_a[P_XL][NK_VRF_ADDR_W-1:0];
    xuop[NK_XL_U_VS2+:NK_VRF_ADDR_W] = uo_b[P_XL][NK_VRF_ADDR_W-1:0];
    xuop[NK_XL_U_S1V] = uo_s1v[P_XL];
    xuop[NK_XL_U_S2V] = uo_s2v[P_XL];
    xuop[NK_XL_U_VM] = sl_vm_q[c3];
    xuop[NK_XL_U_FIRST] = !sl_started_q[c3];
    xuop[NK_XL_U_SHIFT+:NK_XL_SHIFT_W] = uo_shift[P_XL];
    xuop[NK_XL_U_INS] = uo_ins[P_XL];
    xuop[NK_XL_U_INS_POS+:NK_XL_SHIFT_W] = uo_ins_pos[P_XL];
    xuop[NK_XL_U_MIDX+:NK_LN_MIDX_W] = uo_midx[P_XL];
    xuop[NK_XL_U_VSTART+:NK_VSTART_W] = uo_vstart[P_XL];
    xuop[NK_XL_U_VL+:NK_VL_W] = sl_vl_q[c3];
    xuop[NK_XL_U_MASK] = sl_mask_from_q[c3];
    xuop[NK_XL_U_MASK_TO] = sl_mask_to_q[c3];

    // final step of a reduction: combine the lane accumulators into vd[0]
    tuop = {NK_XL_UOP_W{1'b0}};
    tuop[NK_XL_U_OP+:NK_XL_OP_W]      = (sl_cls_q[tail_slot] == C_WRED) ? NK_XL_REDSUM
                                                                       : NK_XL_REDSUM + {2'd0, sl_op_q[tail_slot][2:0]};
    tuop[NK_XL_U_SEW+:NK_SEW_W] = sl_sew_to_q[tail_slot];
    tuop[NK_XL_U_TAG+:NK_LN_TAG_W] = tail_slot[NK_LN_TAG_W-1:0];
    tuop[NK_XL_U_VD+:NK_VRF_ADDR_W] = {sl_vd_q[tail_slot], 1'b0};
    tuop[NK_XL_U_VS1+:NK_VRF_ADDR_W] = {sl_vs1_q[tail_slot], 1'b0};
    tuop[NK_XL_U_VS2+:NK_VRF_ADDR_W] = {sl_vs2_q[tail_slot], 1'b0};
    tuop[NK_XL_U_VM] = 1'b1;
    tuop[NK_XL_U_VL+:NK_VL_W] = sl_vl_q[tail_slot];
  end

  // ==========================================================================
  // Head instruction: EEW record, reshuffles and slot allocation
  // ==========================================================================

  // ==========================================================================
  // EEW record and head decode
  // ==========================================================================

  wire rs_need;
  wire [4:0] rs_reg;
  wire [1:0] rs_to;
  wire [1:0] rs_from;
  wire rs_to_mask;
  wire rs_from_mask;
  wire [1:0] hd_sd;
  wire [1:0] hd_lay_d;
  wire [3:0] hd_nd;
  wire [3:0] hd_nb;
  wire [GROUPS_W-1:0] hd_u0;
  wire [GROUPS_W-1:0] hd_u1;
  wire [PTR_W-1:0] hd_dlo;
  wire [PTR_W-1:0] hd_dhi;
  wire [PTR_W-1:0] hd_alo;
  wire [PTR_W-1:0] hd_ahi;
  wire [PTR_W-1:0] hd_blo;
  wire [PTR_W-1:0] hd_bhi;
  wire hd_endwr;
  wire [OFF_W-1:0] hd_off;
  wire [8*3-1:0] hd_lsu_layout;
  wire rs_go;
  wire hd_go;

  nk_vseq_head u_head (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .hd_unit_i   (hd_unit_i),
      .hd_cls_i    (hd_cls_i),
      .hd_op_i     (hd_op_i),
      .hd_sew_i    (hd_sew_i),
      .hd_emul_i   (hd_emul_i),
      .hd_vd_i     (hd_vd_i),
      .hd_vs1_i    (hd_vs1_i),
      .hd_vs2_i    (hd_vs2_i),
      .hd_vm_i     (hd_vm_i),
      .hd_vs1_vec_i(hd_vs1_vec_i),
      .hd_scalar_i (hd_scalar_i),
      .hd_ext_i    (hd_ext_i),
      .hd_vl_i     (hd_vl_i),
      .hd_vstart_i (hd_vstart_i),
      .hd_store_i  (hd_store_i),
      .hd_mode_i   (hd_mode_i),
      .hd_go_i     (hd_go),
      .rs_go_i     (rs_go),
      .rs_need_o   (rs_need),
      .rs_reg_o    (rs_reg),
      .rs_to_sew_o (rs_to),
      .rs_to_mask_o(rs_to_mask),
      .rs_from_o   (rs_from),
      .rs_from_mask_o(rs_from_mask),
      .sd_o        (hd_sd),
      .lay_sew_o   (hd_lay_d),
      .nd_o        (hd_nd),
      .nb_o        (hd_nb),
      .u0_o        (hd_u0),
      .u1_o        (hd_u1),
      .dlo_o       (hd_dlo),
      .dhi_o       (hd_dhi),
      .alo_o       (hd_alo),
      .ahi_o       (hd_ahi),
      .blo_o       (hd_blo),
      .bhi_o       (hd_bhi),
      .endwr_o     (hd_endwr),
      .off_o       (hd_off),
      .lsu_layout_o(hd_lsu_layout)
  );

  reg [1:0] hd_unit_x;
  reg [SL_W-1:0] hd_slot;
  reg hd_slot_ok;

  always @(*) begin
    // a free slot of the unit, and the unit not still issuing
    hd_unit_x  = rs_need ? U_XL : hd_unit_i;
    hd_slot    = {hd_unit_x, 1'b0};
    hd_slot_ok = 1'b0;
    if (!sl_valid_q[{hd_unit_x, 1'b1}]) begin
      hd_slot    = {hd_unit_x, 1'b1};
      hd_slot_ok = 1'b1;
    end
    if (!sl_valid_q[{hd_unit_x, 1'b0}]) begin
      hd_slot    = {hd_unit_x, 1'b0};
      hd_slot_ok = 1'b1;
    end
    if ((hd_unit_x != U_LSU) && cur_any[hd_unit_x]) begin
      hd_slot_ok = 1'b0;
    end
    if ((hd_unit_x == U_LSU) && lx_valid_o) begin
      hd_slot_ok = 1'b0;
    end
  end

  assign hd_ready_o = hd_valid_i && hd_slot_ok && !rs_need;
  assign rs_go      = hd_valid_i && hd_slot_ok && rs_need;
  assign hd_go      = hd_ready_o;
  wire alloc = rs_go || hd_go;
  wire [GROUPS_W-1:0] alloc_u0 = rs_go ? 5'd0 : hd_u0;
  wire [GROUPS_W-1:0] alloc_u1 = rs_go ? 5'd2 : hd_u1;

  // ==========================================================================
  // Load/store slots
  // ==========================================================================

  // Memory slot k of nk_vseq is execution slot k of nk_vlsu, which reports
  // progress and completion per slot.
  reg [1:0] lsu_exec_q;
  reg lsu_pend_q;
  reg [SL_W-1:0] lsu_s;
  reg [PTR_W-1:0] lsu_first;
  reg [PTR_W-1:0] lsu_lim;
  reg [PTR_W-1:0] lsu_blk;
  reg [PTR_W-1:0] lsu_cand;
  reg [PTR_W-1:0] lsu_avail[0:1];

  wire lx_take = lx_valid_o && lx_ready_i;
  assign lx_slot_o = lsu_pend_q;

  // First word of each memory slot's group that an older slot still blocks.
  always @(*) begin : memory_avail
    integer k;
    integer j;

    for (k = 0; k < 2; k = k + 1) begin
      lsu_s     = {U_LSU, k[0]};
      lsu_first = sl_store_q[lsu_s] ? sl_blo_q[lsu_s] : sl_dlo_q[lsu_s];
      lsu_lim   = sl_store_q[lsu_s] ? sl_bhi_q[lsu_s] : sl_dhi_q[lsu_s];
      lsu_blk   = lsu_lim;
      lsu_cand  = {PTR_W{1'b0}};
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (sl_valid_q[j] && sl_older_q[lsu_s][j]) begin
          lsu_cand = (sl_wr_q[j] > sl_dlo_q[j]) ? sl_wr_q[j] : sl_dlo_q[j];
          if ((sl_dhi_q[j] > lsu_first) && (sl_dlo_q[j] < lsu_lim) && (lsu_cand < sl_dhi_q[j])
              && (lsu_cand < lsu_blk)) begin
            lsu_blk = (lsu_cand > lsu_first) ? lsu_cand : lsu_first;
          end
          if (!sl_store_q[lsu_s]) begin
            lsu_cand = (sl_ard_q[j] > sl_alo_q[j]) ? sl_ard_q[j] : sl_alo_q[j];
            if ((sl_ahi_q[j] > lsu_first) && (sl_alo_q[j] < lsu_lim) && (lsu_cand < sl_ahi_q[j])
                && (lsu_cand < lsu_blk)) begin
              lsu_blk = (lsu_cand > lsu_first) ? lsu_cand : lsu_first;
            end
            lsu_cand = (sl_brd_q[j] > sl_blo_q[j]) ? sl_brd_q[j] : sl_blo_q[j];
            if ((sl_bhi_q[j] > lsu_first) && (sl_blo_q[j] < lsu_lim) && (lsu_cand < sl_bhi_q[j])
                && (lsu_cand < lsu_blk)) begin
              lsu_blk = (lsu_cand > lsu_first) ? lsu_cand : lsu_first;
            end
            if (sl_v0_q[j] && (lsu_first < 7'd2)) begin
              lsu_blk = lsu_first;
            end
          end
          if (!sl_vm_q[lsu_s] && (sl_dlo_q[j] < 7'd2) && (sl_wr_q[j] < 7'd2) && (sl_dhi_q[j] > sl_wr_q[j])) begin
            lsu_blk = lsu_first;
          end
        end
      end
      lsu_avail[k] = lsu_blk - {1'b0, sl_vd_q[lsu_s], 1'b0};
    end
  end

  // ==========================================================================
  // State
  // ==========================================================================

  reg [SLOTS-1:0] go_slot;
  reg [SLOTS-1:0] done_slot;
  reg [SL_W-1:0] done_of[0:PORTS-1];

  always @(*) begin : slot_events
    integer k;

    go_slot   = {SLOTS{1'b0}};
    done_slot = {SLOTS{1'b0}};
    for (k = 0; k < PORTS; k = k + 1) begin
      done_of[k] = df_slot_q[k][df_rd_q[k]];
      if (go[k]) begin
        go_slot[cur[k]] = 1'b1;
      end
      if (port_done[k]) begin
        done_slot[done_of[k]] = 1'b1;
      end
    end
    if (tail_go) begin
      go_slot[tail_slot] = 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : slot_state
    integer k;

    if (!rst_ni) begin
      sl_valid_q   <= {SLOTS{1'b0}};
      sl_issued_q  <= {SLOTS{1'b0}};
      sl_tail_q    <= {SLOTS{1'b0}};
      sl_v0_q      <= {SLOTS{1'b0}};
      sl_endwr_q   <= {SLOTS{1'b0}};
      sl_started_q <= {SLOTS{1'b0}};
      sl_part_q    <= {SLOTS{1'b0}};
      sl_store_q   <= {SLOTS{1'b0}};
      sl_vm_q      <= {SLOTS{1'b1}};
      sl_vs1_vec_q <= {SLOTS{1'b0}};
      sl_ascalar_q <= {SLOTS{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        sl_older_q[k] <= {SLOTS{1'b0}};
        sl_cls_q[k]   <= C_SINGLE;
        sl_out_q[k]   <= 5'd0;
        sl_u_q[k]     <= {GROUPS_W{1'b0}};
        sl_uend_q[k]  <= {GROUPS_W{1'b0}};
        sl_dlo_q[k]   <= {PTR_W{1'b0}};
        sl_dhi_q[k]   <= {PTR_W{1'b0}};
        sl_wr_q[k]    <= {PTR_W{1'b0}};
        sl_alo_q[k]   <= {PTR_W{1'b0}};
        sl_ahi_q[k]   <= {PTR_W{1'b0}};
        sl_ard_q[k]   <= {PTR_W{1'b0}};
        sl_blo_q[k]   <= {PTR_W{1'b0}};
        sl_bhi_q[k]   <= {PTR_W{1'b0}};
        sl_brd_q[k]   <= {PTR_W{1'b0}};
      end
      for (k = 0; k < PORTS; k = k + 1) begin
        df_rd_q[k]    <= {DF_W{1'b0}};
        df_wp_q[k]    <= {DF_W{1'b0}};
        df_cnt_q[k]   <= {(DF_W + 1) {1'b0}};
        df_last_q[k]  <= {DF_DEPTH{1'b0}};
        out_slot_q[k] <= {SL_W{1'b0}};
        out_wr_q[k]   <= {PTR_W{1'b0}};
        out_ard_q[k]  <= {PTR_W{1'b0}};
        out_brd_q[k]  <= {PTR_W{1'b0}};
      end
      out_last_q  <= {PORTS{1'b0}};
      alu_valid_o <= 1'b0;
      mac_valid_o <= 1'b0;
      xl_valid_o  <= 1'b0;
      lx_valid_o  <= 1'b0;
      lx_vreg_o   <= 5'd0;
      lx_vm_o     <= 1'b1;
      lx_layout_o <= {(8 * 3) {1'b0}};
      lx_avail_o  <= {(2 * GROUPS_W) {1'b0}};
      lsu_exec_q  <= 2'b00;
      lsu_pend_q  <= 1'b0;
      sr_valid_o  <= 1'b0;
      sr_busy_q   <= 1'b0;
      sr_rd_o     <= 5'd0;
      sr_data_o   <= 64'd0;
    end else begin

      // ---------------------------------------------------------------- allocation
      if (alloc) begin
        sl_valid_q[hd_slot]   <= 1'b1;
        sl_issued_q[hd_slot]  <= (hd_go && (hd_unit_i == U_LSU)) || (alloc_u1 <= alloc_u0);
        sl_tail_q[hd_slot]    <= 1'b0;
        sl_started_q[hd_slot] <= 1'b0;
        sl_part_q[hd_slot]    <= 1'b0;
        sl_u_q[hd_slot]       <= alloc_u0;
        sl_uend_q[hd_slot]    <= alloc_u1;
        sl_older_q[hd_slot]   <= sl_valid_q;
        for (k = 0; k < SLOTS; k = k + 1) begin
          if (k[SL_W-1:0] != hd_slot) begin
            sl_older_q[k][hd_slot] <= 1'b0;
          end
        end
      end
      if (rs_go) begin
        sl_cls_q[hd_slot]     <= C_RESHUF;
        sl_store_q[hd_slot]   <= 1'b0;
        sl_vm_q[hd_slot]      <= 1'b1;
        sl_vs1_vec_q[hd_slot] <= 1'b0;
        sl_ascalar_q[hd_slot] <= 1'b0;
        sl_v0_q[hd_slot]      <= 1'b0;
        sl_endwr_q[hd_slot]   <= 1'b0;
        sl_dlo_q[hd_slot]     <= {1'b0, rs_reg, 1'b0};
        sl_dhi_q[hd_slot]     <= {1'b0, rs_reg, 1'b0} + 7'd2;
        sl_wr_q[hd_slot]      <= {1'b0, rs_reg, 1'b0};
        sl_blo_q[hd_slot]     <= {1'b0, rs_reg, 1'b0};
        sl_bhi_q[hd_slot]     <= {1'b0, rs_reg, 1'b0} + 7'd2;
        sl_brd_q[hd_slot]     <= {1'b0, rs_reg, 1'b0};
        sl_alo_q[hd_slot]     <= 7'd0;
        sl_ahi_q[hd_slot]     <= 7'd0;
        sl_ard_q[hd_slot]     <= 7'd0;
      end
      if (hd_go) begin
        sl_cls_q[hd_slot] <= hd_cls_i;
        sl_store_q[hd_slot] <= hd_store_i && (hd_cls_i == C_MEM);
        sl_vm_q[hd_slot] <= hd_vm_i;
        sl_vs1_vec_q[hd_slot] <= hd_vs1_vec_i || (hd_cls_i == C_RED) || (hd_cls_i == C_WRED);
        sl_ascalar_q[hd_slot] <= hd_ascalar_i;
        sl_v0_q[hd_slot] <= !hd_vm_i;
        sl_endwr_q[hd_slot] <= hd_endwr;
        sl_dlo_q[hd_slot] <= hd_dlo;
        sl_dhi_q[hd_slot] <= hd_dhi;
        sl_wr_q[hd_slot] <= hd_dlo;
        sl_alo_q[hd_slot] <= hd_alo;
        sl_ahi_q[hd_slot] <= ((hd_cls_i == C_RED) || (hd_cls_i == C_WRED)) ? hd_alo + 7'd1 : hd_ahi;
        sl_ard_q[hd_slot] <= hd_alo;
        sl_blo_q[hd_slot] <= hd_blo;
        sl_bhi_q[hd_slot] <= hd_bhi;
        sl_brd_q[hd_slot] <= hd_blo;
      end

      // ---------------------------------------------------------------- memory issue
      if (hd_go && (hd_unit_i == U_LSU)) begin
        lx_valid_o <= 1'b1;
        lx_vreg_o  <= hd_vd_i;
        lx_vm_o    <= hd_vm_i;
        lx_layout_o <= hd_lsu_layout;
        lsu_pend_q <= hd_slot[0];
      end
      if (lx_take) begin
        lx_valid_o <= 1'b0;
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (lx_take && (lsu_pend_q == k[0])) begin
          lsu_exec_q[k] <= 1'b1;
        end else if (lx_done_i[k]) begin
          lsu_exec_q[k] <= 1'b0;
        end
        lx_avail_o[k*GROUPS_W+:GROUPS_W] <= (lsu_avail[k] > 7'd16) ? 5'd16 : lsu_avail[k][GROUPS_W-1:0];

        // memory slot pointers follow nk_vlsu's progress
        if (sl_valid_q[6+k] && lsu_exec_q[k]) begin
          if (sl_store_q[6+k]) begin
            sl_brd_q[6+k] <= base_word(sl_vd_q[6+k], lx_prog_i[k*GROUPS_W+:GROUPS_W]);
          end else begin
            sl_wr_q[6+k] <= base_word(sl_vd_q[6+k], lx_prog_i[k*GROUPS_W+:GROUPS_W]);
          end
        end
        if (lx_done_i[k]) begin
          sl_valid_q[6+k] <= 1'b0;
        end
      end

      // ---------------------------------------------------------------- micro-operation issue
      if (port_take[0]) begin
        alu_valid_o <= 1'b0;
      end
      if (port_take[1]) begin
        mac_valid_o <= 1'b0;
      end
      if (port_take[2]) begin
        xl_valid_o <= 1'b0;
      end
      for (k = 0; k < PORTS; k = k + 1) begin
        if (go[k]) begin
          out_slot_q[k] <= cur[k];
          out_wr_q[k] <= uo_nwr[k];
          out_ard_q[k] <= uo_nard[k];
          out_brd_q[k] <= uo_nbrd[k];
          out_last_q[k]        <= uo_last[k] && (sl_cls_q[cur[k]] != C_RED) && (sl_cls_q[cur[k]] != C_WRED);
          sl_started_q[cur[k]] <= 1'b1;
          sl_part_q[cur[k]]    <= ((sl_cls_q[cur[k]] == C_NARROW) || (sl_cls_q[cur[k]] == C_WRED))
                                && !sl_part_q[cur[k]];
          if (uo_step[k]) begin
            sl_u_q[cur[k]] <= sl_u_q[cur[k]] + 1'b1;
          end
          if (uo_last[k]) begin
            if ((sl_cls_q[cur[k]] == C_RED) || (sl_cls_q[cur[k]] == C_WRED)) begin
              sl_tail_q[cur[k]] <= 1'b1;
            end else begin
              sl_issued_q[cur[k]] <= 1'b1;
              sl_v0_q[cur[k]]     <= 1'b0;
            end
          end
          if ((k == P_XL) && (sl_cls_q[cur[k]] == C_XSCALAR)) begin
            sr_busy_q <= 1'b1;
          end
        end
      end
      if (tail_go) begin
        out_slot_q[P_XL]       <= tail_slot;
        out_wr_q[P_XL]         <= sl_dhi_q[tail_slot];
        out_ard_q[P_XL]        <= sl_ahi_q[tail_slot];
        out_brd_q[P_XL]        <= sl_bhi_q[tail_slot];
        out_last_q[P_XL]       <= 1'b1;
        sl_tail_q[tail_slot]   <= 1'b0;
        sl_issued_q[tail_slot] <= 1'b1;
        sl_v0_q[tail_slot]     <= 1'b0;
      end
      if (go[0]) begin
        alu_valid_o <= 1'b1;
        alu_uop_o   <= lane_uop[0];
      end
      if (go[1]) begin
        mac_valid_o <= 1'b1;
        mac_uop_o   <= lane_uop[1];
      end
      if (go[P_XL] || tail_go) begin
        xl_valid_o <= 1'b1;
        xl_uop_o   <= tail_go ? tuop : xuop;
      end

      // ---------------------------------------------------------------- done FIFOs
      for (k = 0; k < PORTS; k = k + 1) begin
        if (port_take[k]) begin
          df_slot_q[k][df_wp_q[k]] <= out_slot_q[k];
          df_wr_q[k][df_wp_q[k]]   <= out_wr_q[k];
          df_ard_q[k][df_wp_q[k]]  <= out_ard_q[k];
          df_brd_q[k][df_wp_q[k]]  <= out_brd_q[k];
          df_last_q[k][df_wp_q[k]] <= out_last_q[k];
          df_wp_q[k]               <= df_wp_q[k] + 1'b1;
        end
        if (port_done[k]) begin
          df_rd_q[k] <= df_rd_q[k] + 1'b1;
          if (!sl_endwr_q[done_of[k]] || df_last_q[k][df_rd_q[k]]) begin
            sl_wr_q[done_of[k]] <= df_wr_q[k][df_rd_q[k]];
          end
          sl_ard_q[done_of[k]] <= df_ard_q[k][df_rd_q[k]];
          sl_brd_q[done_of[k]] <= df_brd_q[k][df_rd_q[k]];
          if ((k == P_XL) && (sl_cls_q[done_of[k]] == C_XSCALAR)) begin
            sr_valid_o <= 1'b1;
            sr_rd_o    <= sl_vd_q[done_of[k]];
            sr_data_o  <= xl_done_data_i;
            sr_busy_q  <= 1'b0;
          end
        end
        df_cnt_q[k] <= df_cnt_q[k] + {{DF_W{1'b0}}, port_take[k]} - {{DF_W{1'b0}}, port_done[k]};
      end
      if (sr_valid_o && sr_ready_i) begin
        sr_valid_o <= 1'b0;
      end

      // ---------------------------------------------------------------- completion
      for (k = 0; k < SLOTS - 2; k = k + 1) begin
        sl_out_q[k] <= sl_out_q[k] + {4'd0, go_slot[k]} - {4'd0, done_slot[k]};
        if (sl_valid_q[k] && sl_issued_q[k] && !go_slot[k]
            && ((sl_out_q[k] == 5'd0) || ((sl_out_q[k] == 5'd1) && done_slot[k]))) begin
          sl_valid_q[k] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Slot payload
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rs_go) begin
      sl_op_q[hd_slot]     <= {2'b00, NK_XL_RESHUF};
      sl_sew_q[hd_slot]    <= rs_from;
      sl_sew_to_q[hd_slot] <= rs_to;
      sl_vd_q[hd_slot]     <= rs_reg;
      sl_vs1_q[hd_slot]    <= rs_reg;
      sl_vs2_q[hd_slot]    <= rs_reg;
      sl_scalar_q[hd_slot] <= 64'd0;
      sl_vl_q[hd_slot]     <= hd_vl_i;
      sl_vstart_q[hd_slot] <= {NK_VSTART_W{1'b0}};
      sl_off_q[hd_slot]    <= {OFF_W{1'b0}};
      sl_nw_q[hd_slot]     <= 5'd2;
      sl_mask_from_q[hd_slot] <= rs_from_mask;
      sl_mask_to_q[hd_slot] <= rs_to_mask;
    end
    if (hd_go) begin
      sl_op_q[hd_slot] <= hd_op_i;
      sl_sew_q[hd_slot] <= (hd_cls_i == C_WHOLE) ? hd_lay_d : hd_sew_i;
      sl_sew_to_q[hd_slot] <= hd_sd;
      sl_vd_q[hd_slot] <= hd_vd_i;
      sl_vs1_q[hd_slot] <= hd_vs1_i;
      sl_vs2_q[hd_slot] <= hd_vs2_i;
      sl_scalar_q[hd_slot] <= hd_scalar_i;
      sl_ext_q[hd_slot] <= hd_ext_i;
      sl_vl_q[hd_slot]     <= (hd_cls_i == C_MVSX) ? {{(NK_VL_W - 1) {1'b0}}, hd_vl_i != 0} :
                              (hd_cls_i == C_WHOLE) ? {hd_nd, 6'd0} >> hd_lay_d : hd_vl_i;
      sl_vstart_q[hd_slot] <= hd_vstart_i;
      sl_vxrm_q[hd_slot] <= hd_vxrm_i;
      sl_off_q[hd_slot] <= hd_off;
      sl_nw_q[hd_slot] <= {hd_nb, 1'b0};
      sl_mask_from_q[hd_slot] <= 1'b0;
      sl_mask_to_q[hd_slot] <= 1'b0;
    end
  end

endmodule
