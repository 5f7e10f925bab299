// ============================================================================
// nk_vseq.v : vector sequencer
// ============================================================================

module nk_vseq (
    clk_i,
    rst_ni,
    vd_valid_i,
    vd_insn_i,
    vd_rs1_i,
    vd_rs2_i,
    vd_ready_o,
    vd_illegal_o,
    vd_vl_o,
    vc_valid_i,
    vc_addr_i,
    vc_op_i,
    vc_operand_i,
    vc_ready_o,
    vc_rdata_o,
    vr_valid_o,
    vr_ready_i,
    vr_rd_o,
    vr_data_o,
    fence_req_i,
    fence_ack_o,
    hold_i,
    lane_map_o,
    ck_valid_o,
    ck_ready_i,
    ck_store_o,
    ck_mode_o,
    ck_eew_o,
    ck_base_o,
    ck_stride_o,
    ck_index_o,
    ck_vstart_o,
    ck_evl_o,
    vm_chk_valid_i,
    vm_chk_fault_i,
    vm_chk_elem_i,
    vm_chk_trim_i,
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
    xl_done_data_i,
    vxsat_i,
    lane_idle_i,
    busy_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  // ---------------------------------------------------------------- CSR addresses
  localparam [11:0] CSR_VSTART = 12'h008;
  localparam [11:0] CSR_VXSAT = 12'h009;
  localparam [11:0] CSR_VXRM = 12'h00a;
  localparam [11:0] CSR_VCSR = 12'h00f;
  localparam [11:0] CSR_VL = 12'hc20;
  localparam [11:0] CSR_VTYPE = 12'hc21;
  localparam [11:0] CSR_VLENB = 12'hc22;

  localparam [1:0] CSR_READ = 2'd0;
  localparam [1:0] CSR_WRITE = 2'd1;
  localparam [1:0] CSR_SET = 2'd2;

  localparam [1:0] U_LSU = 2'd3;

  localparam QUEUE_DEPTH = NK_VQ_DEPTH;
  localparam QUEUE_PTR_W = 3;
  localparam GROUPS_W = 5;
  localparam [11:0] LANE_MAP_IDENTITY = 12'b011_010_001_000;

  input wire clk_i;
  input wire rst_ni;
  input wire vd_valid_i;
  input wire [31:0] vd_insn_i;
  input wire [63:0] vd_rs1_i;
  input wire [63:0] vd_rs2_i;
  output wire vd_ready_o;
  output wire vd_illegal_o;
  output wire [63:0] vd_vl_o;
  input wire vc_valid_i;
  input wire [11:0] vc_addr_i;
  input wire [1:0] vc_op_i;
  input wire [63:0] vc_operand_i;
  output wire vc_ready_o;
  output reg [63:0] vc_rdata_o;
  output wire vr_valid_o;
  input wire vr_ready_i;
  output wire [4:0] vr_rd_o;
  output wire [63:0] vr_data_o;
  input wire fence_req_i;
  output reg fence_ack_o;
  input wire hold_i;
  output reg [NK_LN_MAP_W-1:0] lane_map_o;
  output wire ck_valid_o;
  input wire ck_ready_i;
  output wire ck_store_o;
  output wire [2:0] ck_mode_o;
  output wire [1:0] ck_eew_o;
  output wire [63:0] ck_base_o;
  output wire [63:0] ck_stride_o;
  output wire [6:0] ck_index_o;
  output wire [NK_VSTART_W-1:0] ck_vstart_o;
  output wire [NK_VL_W-1:0] ck_evl_o;
  input wire vm_chk_valid_i;
  input wire vm_chk_fault_i;
  input wire [NK_VSTART_W-1:0] vm_chk_elem_i;
  input wire vm_chk_trim_i;
  output wire lx_valid_o;
  input wire lx_ready_i;
  output wire lx_slot_o;
  output wire [4:0] lx_vreg_o;
  output wire lx_vm_o;
  output wire [8*3-1:0] lx_layout_o;
  output wire [2*GROUPS_W-1:0] lx_avail_o;
  input wire [2*GROUPS_W-1:0] lx_prog_i;
  input wire [1:0] lx_done_i;
  output wire alu_valid_o;
  input wire alu_ready_i;
  output wire [NK_LN_UOP_W-1:0] alu_uop_o;
  output wire mac_valid_o;
  input wire mac_ready_i;
  output wire [NK_LN_UOP_W-1:0] mac_uop_o;
  output wire xl_valid_o;
  input wire xl_ready_i;
  output wire [NK_XL_UOP_W-1:0] xl_uop_o;
  input wire alu_done_i;
  input wire mac_done_i;
  input wire xl_done_i;
  input wire [63:0] xl_done_data_i;
  input wire vxsat_i;
  input wire [NK_LANE_SLOTS-1:0] lane_idle_i;
  output wire busy_o;


  // ==========================================================================
  // Vector CSRs
  // ==========================================================================

  reg [2:0] vsew_q;
  reg [2:0] vlmul_q;
  reg vta_q;
  reg vma_q;
  reg vill_q;
  reg [NK_VL_W-1:0] vl_q;
  reg [NK_VSTART_W-1:0] vstart_q;
  reg [1:0] vxrm_q;
  reg vxsat_q;

  // ==========================================================================
  // Decode
  // ==========================================================================

  wire dec_illegal;
  wire dec_vset;
  wire [7:0] dec_vtype;
  wire dec_vill;
  wire [NK_VL_W-1:0] dec_vl;
  wire [1:0] dec_unit;
  wire [3:0] dec_cls;
  wire [6:0] dec_op;
  wire [1:0] dec_sew;
  wire [2:0] dec_emul;
  wire [4:0] dec_vd;
  wire [4:0] dec_vs1;
  wire [4:0] dec_vs2;
  wire dec_vm;
  wire dec_vs1_vec;
  wire dec_ascalar;
  wire [63:0] dec_scalar;
  wire [1:0] dec_ext;
  wire [NK_VL_W-1:0] dec_evl;
  wire dec_store;
  wire [2:0] dec_mode;

  nk_vseq_decode u_decode (
      .insn_i      (vd_insn_i),
      .rs1_i       (vd_rs1_i),
      .rs2_i       (vd_rs2_i),
      .vtype_sew_i (vsew_q[1:0]),
      .vtype_lmul_i(vlmul_q),
      .vill_i      (vill_q),
      .vl_i        (vl_q),
      .vstart_i    (vstart_q),
      .illegal_o   (dec_illegal),
      .vset_o      (dec_vset),
      .vset_vtype_o(dec_vtype),
      .vset_vill_o (dec_vill),
      .vset_vl_o   (dec_vl),
      .unit_o      (dec_unit),
      .cls_o       (dec_cls),
      .op_o        (dec_op),
      .sew_o       (dec_sew),
      .emul_o      (dec_emul),
      .vd_o        (dec_vd),
      .vs1_o       (dec_vs1),
      .vs2_o       (dec_vs2),
      .vm_o        (dec_vm),
      .vs1_vec_o   (dec_vs1_vec),
      .ascalar_o   (dec_ascalar),
      .scalar_o    (dec_scalar),
      .ext_o       (dec_ext),
      .evl_o       (dec_evl),
      .mem_store_o (dec_store),
      .mem_mode_o  (dec_mode)
  );

  wire illegal = dec_illegal;
  wire is_mem = dec_unit == U_LSU;

  // ==========================================================================
  // Overlaps that need one register in two layouts
  // ==========================================================================

  // Classified at dispatch, so the queue head only adds the layout record.
  // A masked instruction that reads v0 as data goes first, and a widening
  // or mask result takes its overlap with vs2 ahead of one with vs1.
  function automatic same_group;
    input [4:0] first;
    input [4:0] second;
    input [2:0] emul;
    begin
      same_group = emul[2] ? (first == second) : ((first >> emul[1:0]) == (second >> emul[1:0]));
    end
  endfunction

  reg [NK_VOVL_W-1:0] dec_overlap;
  reg dec_wide_fits;
  reg dec_reads_vs2;
  reg dec_reads_vs1;

  always @(*) begin
    dec_reads_vs2 = (dec_cls != NK_VC_MVSX) && !((dec_cls == NK_VC_SINGLE) && (dec_unit == NK_VU_ALU)
        && ((dec_op == NK_ALU_ID) || (dec_op == NK_ALU_MV)));
    dec_reads_vs1 = dec_vs1_vec || (dec_cls == NK_VC_RED) || (dec_cls == NK_VC_WRED);
    dec_wide_fits = !dec_emul[2] && (dec_emul[1:0] >= ((dec_cls == NK_VC_EXT) ? dec_ext : 2'd1));
    dec_overlap = NK_VOVL_NONE;
    case (dec_cls)
      NK_VC_WIDEN, NK_VC_WIDEW, NK_VC_WMAC, NK_VC_EXT: begin
        if (dec_wide_fits && (dec_cls != NK_VC_WIDEW) && same_group(
                dec_vs2, dec_vd, dec_emul
            )) begin
          dec_overlap = NK_VOVL_WIDE2;
        end else if (dec_wide_fits && (dec_cls != NK_VC_EXT) && dec_vs1_vec && same_group(
                dec_vs1, dec_vd, dec_emul
            )) begin
          dec_overlap = NK_VOVL_WIDE1;
        end
      end
      NK_VC_MASKOUT: begin
        if (dec_vd == dec_vs2) begin
          dec_overlap = NK_VOVL_MASK2;
        end else if (dec_vs1_vec && (dec_vd == dec_vs1)) begin
          dec_overlap = NK_VOVL_MASK1;
        end
      end
      NK_VC_WRED: begin
        if (same_group(dec_vd, dec_vs2, dec_emul)) begin
          dec_overlap = NK_VOVL_WRED;
        end
      end
      default: begin
      end
    endcase
    if (!dec_vm && ((dec_unit == NK_VU_ALU) || (dec_unit == NK_VU_MAC))) begin
      if (dec_reads_vs2 && (dec_vs2 == 5'd0)) begin
        dec_overlap = NK_VOVL_V0S2;
      end else if (dec_reads_vs1 && (dec_vs1 == 5'd0)) begin
        dec_overlap = NK_VOVL_V0S1;
      end
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  reg [QUEUE_PTR_W:0] queue_count_q;
  wire queue_space = queue_count_q < QUEUE_DEPTH;
  wire csr_busy = vc_valid_i;
  wire fenced = fence_req_i;

  // A partition hold keeps vector memory instructions from their check, so
  // one that has not begun its check is checked under the new table.
  wire mem_ok = !hold_i && ck_ready_i;
  wire accept_ok = dec_vset ? 1'b1 : (queue_space && (!is_mem || mem_ok));
  assign vd_ready_o   = vd_valid_i && !fenced && !csr_busy && (illegal || accept_ok);
  assign vd_illegal_o = illegal;
  assign vd_vl_o      = {{(64 - NK_VL_W) {1'b0}}, dec_vl};

  wire dispatch_take = vd_ready_o && !illegal;
  wire queue_push = dispatch_take && !dec_vset;

  assign ck_valid_o  = vd_valid_i && !fenced && !csr_busy && !illegal && is_mem && queue_space && !hold_i;
  assign ck_store_o = dec_store;
  assign ck_mode_o = dec_mode;
  assign ck_eew_o = dec_sew;
  assign ck_base_o = vd_rs1_i;
  assign ck_stride_o = vd_rs2_i;
  assign ck_index_o = {dec_ext, dec_vs2};
  assign ck_vstart_o = vstart_q;
  assign ck_evl_o = dec_evl;

  // ==========================================================================
  // Instruction queue
  // ==========================================================================

  reg [1:0] queue_unit[0:QUEUE_DEPTH-1];
  reg [3:0] queue_cls[0:QUEUE_DEPTH-1];
  reg [6:0] queue_op[0:QUEUE_DEPTH-1];
  reg [1:0] queue_sew[0:QUEUE_DEPTH-1];
  reg [2:0] queue_emul[0:QUEUE_DEPTH-1];
  reg [4:0] queue_vd[0:QUEUE_DEPTH-1];
  reg [4:0] queue_vs1[0:QUEUE_DEPTH-1];
  reg [4:0] queue_vs2[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_vm;
  reg [QUEUE_DEPTH-1:0] queue_vs1_vec;
  reg [QUEUE_DEPTH-1:0] queue_ascalar;
  reg [63:0] queue_scalar[0:QUEUE_DEPTH-1];
  reg [1:0] queue_ext[0:QUEUE_DEPTH-1];
  reg [NK_VL_W-1:0] queue_vl[0:QUEUE_DEPTH-1];
  reg [NK_VSTART_W-1:0] queue_vstart[0:QUEUE_DEPTH-1];
  reg [1:0] queue_vxrm[0:QUEUE_DEPTH-1];
  reg [NK_VOVL_W-1:0] queue_overlap[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_head_q;
  reg [QUEUE_PTR_W-1:0] queue_tail_q;

  wire head_valid = queue_count_q != 0;
  wire head_ready;
  wire queue_pop = head_valid && head_ready;
  wire issue_idle;

  // A memory instruction has no operation code, so its op field holds the
  // store flag and the access mode.
  always @(posedge clk_i) begin
    if (queue_push) begin
      queue_unit[queue_tail_q]    <= dec_unit;
      queue_cls[queue_tail_q]     <= dec_cls;
      queue_op[queue_tail_q]      <= is_mem ? {3'd0, dec_store, dec_mode} : dec_op;
      queue_sew[queue_tail_q]     <= dec_sew;
      queue_emul[queue_tail_q]    <= dec_emul;
      queue_vd[queue_tail_q]      <= dec_vd;
      queue_vs1[queue_tail_q]     <= dec_vs1;
      queue_vs2[queue_tail_q]     <= dec_vs2;
      queue_scalar[queue_tail_q]  <= dec_scalar;
      queue_ext[queue_tail_q]     <= dec_ext;
      queue_vl[queue_tail_q]      <= is_mem ? dec_evl : vl_q;
      queue_vstart[queue_tail_q]  <= vstart_q;
      queue_vxrm[queue_tail_q]    <= vxrm_q;
      queue_overlap[queue_tail_q] <= dec_overlap;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_head_q  <= {QUEUE_PTR_W{1'b0}};
      queue_tail_q  <= {QUEUE_PTR_W{1'b0}};
      queue_count_q <= {(QUEUE_PTR_W + 1) {1'b0}};
      queue_vm      <= {QUEUE_DEPTH{1'b1}};
      queue_vs1_vec <= {QUEUE_DEPTH{1'b0}};
      queue_ascalar <= {QUEUE_DEPTH{1'b0}};
    end else begin
      if (queue_push) begin
        queue_tail_q                <= queue_tail_q + 1'b1;
        queue_vm[queue_tail_q]      <= dec_vm;
        queue_vs1_vec[queue_tail_q] <= dec_vs1_vec;
        queue_ascalar[queue_tail_q] <= dec_ascalar;
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + {{QUEUE_PTR_W{1'b0}}, queue_push} - {{QUEUE_PTR_W{1'b0}}, queue_pop};
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  nk_vseq_issue u_issue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .head_valid_i  (head_valid),
      .head_ready_o  (head_ready),
      .head_unit_i   (queue_unit[queue_head_q]),
      .head_cls_i    (queue_cls[queue_head_q]),
      .head_op_i     (queue_op[queue_head_q]),
      .head_sew_i    (queue_sew[queue_head_q]),
      .head_emul_i   (queue_emul[queue_head_q]),
      .head_vd_i     (queue_vd[queue_head_q]),
      .head_vs1_i    (queue_vs1[queue_head_q]),
      .head_vs2_i    (queue_vs2[queue_head_q]),
      .head_vm_i     (queue_vm[queue_head_q]),
      .head_vs1_vec_i(queue_vs1_vec[queue_head_q]),
      .head_ascalar_i(queue_ascalar[queue_head_q]),
      .head_scalar_i (queue_scalar[queue_head_q]),
      .head_ext_i    (queue_ext[queue_head_q]),
      .head_vl_i     (queue_vl[queue_head_q]),
      .head_vstart_i (queue_vstart[queue_head_q]),
      .head_vxrm_i   (queue_vxrm[queue_head_q]),
      .head_store_i  ((queue_unit[queue_head_q] == U_LSU) && queue_op[queue_head_q][3]),
      .head_mode_i   (queue_op[queue_head_q][2:0]),
      .head_overlap_i(queue_overlap[queue_head_q]),
      .idle_o        (issue_idle),
      .sr_valid_o    (vr_valid_o),
      .sr_rd_o       (vr_rd_o),
      .sr_data_o     (vr_data_o),
      .sr_ready_i    (vr_ready_i),
      .lx_valid_o    (lx_valid_o),
      .lx_ready_i    (lx_ready_i),
      .lx_slot_o     (lx_slot_o),
      .lx_vreg_o     (lx_vreg_o),
      .lx_vm_o       (lx_vm_o),
      .lx_layout_o   (lx_layout_o),
      .lx_avail_o    (lx_avail_o),
      .lx_prog_i     (lx_prog_i),
      .lx_done_i     (lx_done_i),
      .alu_valid_o   (alu_valid_o),
      .alu_ready_i   (alu_ready_i),
      .alu_uop_o     (alu_uop_o),
      .mac_valid_o   (mac_valid_o),
      .mac_ready_i   (mac_ready_i),
      .mac_uop_o     (mac_uop_o),
      .xl_valid_o    (xl_valid_o),
      .xl_ready_i    (xl_ready_i),
      .xl_uop_o      (xl_uop_o),
      .alu_done_i    (alu_done_i),
      .mac_done_i    (mac_done_i),
      .xl_done_i     (xl_done_i),
      .xl_done_data_i(xl_done_data_i)
  );

  // The lanes report their own idle state too, and every vector instruction
  // must be complete before a CSR access or a fence is answered.
  wire unit_idle = issue_idle && (queue_count_q == 0) && !vr_valid_o && (&lane_idle_i);

  // Lane tests start only while no vector instruction is queued or in flight.
  assign busy_o = !issue_idle || (queue_count_q != 0);

  // ==========================================================================
  // CSR port
  // ==========================================================================

  assign vc_ready_o = vc_valid_i && unit_idle;

  reg [63:0] csr_old;
  reg [63:0] csr_new;

  always @(*) begin
    case (vc_addr_i)
      CSR_VSTART: csr_old = {{(64 - NK_VSTART_W) {1'b0}}, vstart_q};
      CSR_VXSAT:  csr_old = {63'd0, vxsat_q};
      CSR_VXRM:   csr_old = {62'd0, vxrm_q};
      CSR_VCSR:   csr_old = {61'd0, vxrm_q, vxsat_q};
      CSR_VL:     csr_old = {{(64 - NK_VL_W) {1'b0}}, vl_q};
      CSR_VTYPE:  csr_old = {vill_q, 55'd0, vma_q, vta_q, vsew_q, vlmul_q};
      CSR_VLENB:  csr_old = NK_VLENB;
      default:    csr_old = 64'd0;
    endcase
    case (vc_op_i)
      CSR_READ:  csr_new = csr_old;
      CSR_WRITE: csr_new = vc_operand_i;
      CSR_SET:   csr_new = csr_old | vc_operand_i;
      default:   csr_new = csr_old & ~vc_operand_i;
    endcase
    vc_rdata_o = csr_old;
  end

  // vstart keeps only the bits of the largest element index
  wire unused_bits = ^csr_new[63:NK_VSTART_W];

  wire csr_we = vc_ready_o && (vc_op_i != CSR_READ);

  // ==========================================================================
  // State
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin : csr_state
    integer k;

    if (!rst_ni) begin
      vsew_q      <= 3'd0;
      vlmul_q     <= 3'd0;
      vta_q       <= 1'b0;
      vma_q       <= 1'b0;
      vill_q      <= 1'b1;
      vl_q        <= {NK_VL_W{1'b0}};
      vstart_q    <= {NK_VSTART_W{1'b0}};
      vxrm_q      <= 2'd0;
      vxsat_q     <= 1'b0;
      fence_ack_o <= 1'b0;
      lane_map_o  <= LANE_MAP_IDENTITY;
    end else begin

      // vsetvl family and vstart
      if (dispatch_take && dec_vset) begin
        vill_q  <= dec_vill;
        vlmul_q <= dec_vtype[2:0];
        vsew_q  <= dec_vtype[5:3];
        vta_q   <= dec_vtype[6];
        vma_q   <= dec_vtype[7];
        vl_q    <= dec_vl;
      end
      if (dispatch_take) begin
        vstart_q <= {NK_VSTART_W{1'b0}};
      end
      if (vm_chk_valid_i && vm_chk_fault_i) begin
        vstart_q <= vm_chk_elem_i;
      end
      if (vm_chk_valid_i && vm_chk_trim_i) begin
        vl_q <= {1'b0, vm_chk_elem_i};
      end

      // fixed-point state
      if (vxsat_i) begin
        vxsat_q <= 1'b1;
      end
      if (csr_we) begin
        case (vc_addr_i)
          CSR_VSTART:
          vstart_q <= csr_new[NK_VSTART_W-1:0];
          CSR_VXSAT: vxsat_q <= csr_new[0];
          CSR_VXRM: vxrm_q <= csr_new[1:0];
          CSR_VCSR: begin
            vxsat_q <= csr_new[0];
            vxrm_q  <= csr_new[2:1];
          end
          default: begin
          end
        endcase
      end

      // Sparing is not built: a fence stops dispatch and is acknowledged
      // once the unit is idle, without a copy or a map change.
      fence_ack_o <= fence_req_i && unit_idle && !fence_ack_o;
      for (k = 0; k < NK_LANES; k = k + 1) begin
        lane_map_o[3*k+:3] <= LANE_MAP_IDENTITY[3*k+:3];
      end
    end
  end

endmodule
