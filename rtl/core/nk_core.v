// ============================================================================
// nk_core.v : RV64IMA_Zicsr five-stage scalar core
// ============================================================================

module nk_core (
    clk_i,
    rst_ni,
    hart_id_i,
    mtip_i,
    msip_i,
    meip_i,
    barrier_evt_i,
    boot_addr_i,
    fetch_en_i,
    hold_i,
    icache_inv_i,
    held_o,
    dreq_valid_o,
    dreq_ready_i,
    dreq_op_o,
    dreq_size_o,
    dreq_addr_o,
    dreq_wdata_o,
    dreq_id_o,
    dreq_check_o,
    dreq_fault_i,
    drsp_valid_i,
    drsp_store_i,
    drsp_id_i,
    drsp_data_i,
    drsp_err_i,
    dgrant_i,
    dgrant_id_i,
    ireq_valid_o,
    ireq_ready_i,
    ireq_addr_o,
    ireq_fault_i,
    irsp_valid_i,
    irsp_beat_i,
    irsp_data_i,
    irsp_err_i,
    vd_valid_o,
    vd_insn_o,
    vd_rs1_o,
    vd_rs2_o,
    vd_ready_i,
    vd_illegal_i,
    vd_vl_i,
    vc_valid_o,
    vc_addr_o,
    vc_op_o,
    vc_operand_o,
    vc_ready_i,
    vc_rdata_i,
    vr_valid_i,
    vr_ready_o,
    vr_rd_i,
    vr_data_i,
    vm_chk_valid_i,
    vm_chk_fault_i,
    vm_chk_cause_i,
    vm_chk_tval_i,
    pmp_cfg_o,
    pmp_addr_o,
    priv_u_o,
    vm_ld_pending_i,
    vm_st_pending_i,
    vm_ld_lo_i,
    vm_ld_hi_i,
    vm_st_lo_i,
    vm_st_hi_i,
    core_st_pending_o,
    trc_valid_o,
    trc_pc_o,
    trc_insn_o,
    trc_trap_o,
    trc_intr_o,
    trc_cause_o,
    trc_tval_o,
    trc_rd_we_o,
    trc_rd_o,
    trc_rd_data_o,
    trc_rd_late_o,
    trc_mem_addr_o,
    trc_late_valid_o,
    trc_late_rd_o,
    trc_late_data_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_core.vh"

  localparam PMP_ENTRIES = 8;
  localparam PA_W = 38;
  localparam BHT_W = 9;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_HART_W-1:0] hart_id_i;
  input wire mtip_i;
  input wire msip_i;
  input wire meip_i;
  input wire barrier_evt_i;
  input wire [NK_PADDR_W-1:0] boot_addr_i;
  input wire fetch_en_i;
  input wire hold_i;
  input wire icache_inv_i;
  output wire held_o;
  output wire dreq_valid_o;
  input wire dreq_ready_i;
  output wire [NK_OP_W-1:0] dreq_op_o;
  output wire [NK_SIZE_W-1:0] dreq_size_o;
  output wire [NK_PADDR_W-1:0] dreq_addr_o;
  output wire [63:0] dreq_wdata_o;
  output wire [NK_LOAD_ID_W-1:0] dreq_id_o;
  output wire dreq_check_o;
  input wire dreq_fault_i;
  input wire drsp_valid_i;
  input wire drsp_store_i;
  input wire [NK_LOAD_ID_W-1:0] drsp_id_i;
  input wire [63:0] drsp_data_i;
  input wire drsp_err_i;
  input wire dgrant_i;
  input wire [1:0] dgrant_id_i;
  output wire ireq_valid_o;
  input wire ireq_ready_i;
  output wire [NK_PADDR_W-1:0] ireq_addr_o;
  input wire ireq_fault_i;
  input wire irsp_valid_i;
  input wire [1:0] irsp_beat_i;
  input wire [127:0] irsp_data_i;
  input wire irsp_err_i;
  output wire vd_valid_o;
  output wire [31:0] vd_insn_o;
  output wire [63:0] vd_rs1_o;
  output wire [63:0] vd_rs2_o;
  input wire vd_ready_i;
  input wire vd_illegal_i;
  input wire [63:0] vd_vl_i;
  output wire vc_valid_o;
  output wire [11:0] vc_addr_o;
  output wire [1:0] vc_op_o;
  output wire [63:0] vc_operand_o;
  input wire vc_ready_i;
  input wire [63:0] vc_rdata_i;
  input wire vr_valid_i;
  output wire vr_ready_o;
  input wire [4:0] vr_rd_i;
  input wire [63:0] vr_data_i;
  input wire vm_chk_valid_i;
  input wire vm_chk_fault_i;
  input wire [3:0] vm_chk_cause_i;
  input wire [63:0] vm_chk_tval_i;
  output wire [PMP_ENTRIES*8-1:0] pmp_cfg_o;
  output wire [PMP_ENTRIES*PA_W-1:0] pmp_addr_o;
  output wire priv_u_o;
  input wire vm_ld_pending_i;
  input wire vm_st_pending_i;
  input wire [NK_PADDR_W-1:0] vm_ld_lo_i;
  input wire [NK_PADDR_W-1:0] vm_ld_hi_i;
  input wire [NK_PADDR_W-1:0] vm_st_lo_i;
  input wire [NK_PADDR_W-1:0] vm_st_hi_i;
  output wire core_st_pending_o;
  output wire trc_valid_o;
  output wire [63:0] trc_pc_o;
  output wire [31:0] trc_insn_o;
  output wire trc_trap_o;
  output wire trc_intr_o;
  output wire [63:0] trc_cause_o;
  output wire [63:0] trc_tval_o;
  output wire trc_rd_we_o;
  output wire [4:0] trc_rd_o;
  output wire [63:0] trc_rd_data_o;
  output wire trc_rd_late_o;
  output wire [NK_PADDR_W-1:0] trc_mem_addr_o;
  output wire trc_late_valid_o;
  output wire [4:0] trc_late_rd_o;
  output wire [63:0] trc_late_data_o;

  // ==========================================================================
  // Shared signals
  // ==========================================================================

  wire                        flush;
  wire [                63:0] flush_pc;
  wire                        ex_redirect;
  wire [                63:0] ex_redirect_pc;
  wire                        id_redirect;
  wire [                63:0] id_target;

  wire                        mem_go;
  wire                        mem_ready;
  wire                        ex_go;
  wire                        ex_ready;
  wire                        id_go;
  wire                        id_ready;

  wire                        priv_m;
  wire                        dpriv_m;
  wire                        vs_on;
  wire                        tw;
  wire                        mem_defer;
  wire                        pend_kill;
  wire [PMP_ENTRIES*PA_W-1:0] pmp_mask;

  wire [                31:0] lt_busy;
  wire [                31:0] lt_due;
  wire [                31:0] lt_now;
  wire [                31:0] vr_busy;
  wire                        late_we;
  wire [                 4:0] late_rd;
  wire [                63:0] late_data;
  wire [                63:0] due_data;
  wire                        lt_empty;
  wire                        st_zero;
  wire                        lsu_idle;
  wire                        lsu_pend;
  wire                        lsu_pend_shown;
  wire                        lsu_pend_hs;
  wire                        lsu_m_hs;
  wire                        resv_valid;
  wire [      NK_PADDR_W-1:0] resv_addr;

  wire                        refill_busy;
  wire                        if_valid;
  wire [                63:0] if_pc;
  wire [                31:0] if_insn;
  wire                        if_fault;
  wire [                 1:0] if_count;

  wire                        bht_we;
  wire [           BHT_W-1:0] bht_index;
  wire [                 1:0] bht_count;

  // Stage state of EX, MEM and WB, for hazards and redirects
  wire                        ex_valid_q;
  wire                        ex_wr_q;
  wire [                 4:0] ex_rd_q;
  wire                        ex_slow_q;
  wire                        ex_async_q;
  wire                        ex_branch_q;
  wire                        ex_jalr_q;
  wire                        mem_valid_q;
  wire                        mem_wr_q;
  wire [                 4:0] mem_rd_q;
  wire                        mem_slow_q;
  wire                        mem_async_q;
  wire [                63:0] mem_result_q;
  wire                        wb_valid_q;
  wire                        wb_wr_q;
  wire [                 4:0] wb_rd_q;
  wire                        wb_late_q;
  wire                        wb_async_q;
  wire                        wb_issued_q;
  wire                        wb_commit;
  wire [                63:0] wb_result_q;

  // ==========================================================================
  // IF: fetch and instruction cache
  // ==========================================================================

  // Redirects from WB and EX reach fetch one cycle late, from registers, to
  // keep the commit decision and the branch compare off the RAM address. ID
  // drops what IF holds then.
  reg                         flush_q;
  reg                         ex_redirect_q;
  reg  [                63:0] redirect_pc_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q       <= 1'b0;
      ex_redirect_q <= 1'b0;
    end else begin
      flush_q       <= flush;
      ex_redirect_q <= ex_redirect && !flush;
    end
  end

  // Read only with flush_q or ex_redirect_q, so not reset
  always @(posedge clk_i) begin
    redirect_pc_q <= flush ? flush_pc : ex_redirect_pc;
  end

  wire        fe_redirect = flush_q || ex_redirect_q || id_redirect;
  wire [63:0] fe_redirect_pc = (flush_q || ex_redirect_q) ? redirect_pc_q : id_target;

  // A wrong-path line is not refilled while a branch or JALR in EX may still
  // redirect fetch.
  wire        fe_miss_block = ex_valid_q && (ex_branch_q || ex_jalr_q);
  wire        fence_i_inval;

  nk_core_fetch u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fetch_en_i   (fetch_en_i),
      .boot_addr_i  (boot_addr_i),
      .redirect_i   (fe_redirect),
      .redirect_pc_i(fe_redirect_pc),
      .miss_block_i (fe_miss_block),
      .id_ready_i   (id_ready),
      .hold_i       (hold_i),
      .inval_i      (icache_inv_i || fence_i_inval),
      .priv_m_i     (priv_m),
      .pmp_cfg_i    (pmp_cfg_o),
      .pmp_addr_i   (pmp_addr_o),
      .pmp_mask_i   (pmp_mask),
      .bht_we_i     (bht_we),
      .bht_index_i  (bht_index),
      .bht_count_i  (bht_count),
      .if_valid_o   (if_valid),
      .if_pc_o      (if_pc),
      .if_insn_o    (if_insn),
      .if_fault_o   (if_fault),
      .if_count_o   (if_count),
      .refill_busy_o(refill_busy),
      .ireq_valid_o (ireq_valid_o),
      .ireq_ready_i (ireq_ready_i),
      .ireq_addr_o  (ireq_addr_o),
      .ireq_fault_i (ireq_fault_i),
      .irsp_valid_i (irsp_valid_i),
      .irsp_beat_i  (irsp_beat_i),
      .irsp_data_i  (irsp_data_i),
      .irsp_err_i   (irsp_err_i)
  );

  // ==========================================================================
  // ID: decode, register read, hazards, direct branches
  // ==========================================================================

  reg        id_valid_q;
  reg [63:0] id_pc_q;
  reg [31:0] id_insn_q;
  reg        id_fault_q;
  reg [ 1:0] id_count_q;
  reg        id_redir_done_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_valid_q      <= 1'b0;
      id_insn_q       <= 32'd0;
      id_fault_q      <= 1'b0;
      id_count_q      <= 2'd0;
      id_redir_done_q <= 1'b0;
    end else if (flush || flush_q || ex_redirect || ex_redirect_q) begin
      id_valid_q      <= 1'b0;
      id_redir_done_q <= 1'b0;
    end else if (id_ready) begin
      id_valid_q      <= if_valid && !id_redirect;
      id_insn_q       <= if_fault ? 32'd0 : if_insn;
      id_fault_q      <= if_fault;
      id_count_q      <= if_count;
      id_redir_done_q <= 1'b0;
    end else if (id_redirect) begin
      id_redir_done_q <= 1'b1;
    end
  end

  // Read only with id_valid_q, so not reset
  wire clk_id_take;

  nk_clk_gate u_id_gate (
      .clk_i(clk_i),
      .en_i (id_ready),
      .clk_o(clk_id_take)
  );

  always @(posedge clk_id_take) begin
    id_pc_q <= if_pc;
  end

  // ---------------------------------------------------------------- decode
  wire [ 4:0] dc_rs1;
  wire [ 4:0] dc_rs2;
  wire [ 4:0] dc_rd;
  wire        dc_use_rs1;
  wire        dc_use_rs2;
  wire        dc_write_rd;
  wire [63:0] dc_imm;
  wire [ 2:0] dc_alu_fn;
  wire        dc_alu_alt;
  wire        dc_alu_word;
  wire        dc_a_pc;
  wire        dc_a_zero;
  wire        dc_b_imm;
  wire        dc_branch;
  wire        dc_jal;
  wire        dc_jalr;
  wire        dc_load;
  wire        dc_store;
  wire        dc_amo;
  wire [ 4:0] dc_amo_fn;
  wire [ 1:0] dc_size;
  wire        dc_unsigned;
  wire        dc_mul;
  wire        dc_div;
  wire [ 1:0] dc_md_fn;
  wire        dc_csr;
  wire        dc_csr_write;
  wire [ 1:0] dc_csr_fn;
  wire        dc_ecall;
  wire        dc_ebreak;
  wire        dc_mret;
  wire        dc_wfi;
  wire        dc_fence;
  wire        dc_fence_i;
  wire        dc_vec;
  wire        dc_vec_mem;
  wire        dc_vec_cfg;
  wire        dc_vec_scalar;
  wire        dc_illegal;
  wire        dc_csr_illegal;

  nk_core_decode u_decode (
      .insn_i         (id_insn_q),
      .priv_m_i       (priv_m),
      .vs_on_i        (vs_on),
      .tw_i           (tw),
      .rs1_o          (dc_rs1),
      .rs2_o          (dc_rs2),
      .rd_o           (dc_rd),
      .use_rs1_o      (dc_use_rs1),
      .use_rs2_o      (dc_use_rs2),
      .write_rd_o     (dc_write_rd),
      .imm_o          (dc_imm),
      .alu_fn_o       (dc_alu_fn),
      .alu_alt_o      (dc_alu_alt),
      .alu_word_o     (dc_alu_word),
      .a_pc_o         (dc_a_pc),
      .a_zero_o       (dc_a_zero),
      .b_imm_o        (dc_b_imm),
      .is_branch_o    (dc_branch),
      .is_jal_o       (dc_jal),
      .is_jalr_o      (dc_jalr),
      .is_load_o      (dc_load),
      .is_store_o     (dc_store),
      .is_amo_o       (dc_amo),
      .amo_fn_o       (dc_amo_fn),
      .mem_size_o     (dc_size),
      .mem_unsigned_o (dc_unsigned),
      .is_mul_o       (dc_mul),
      .is_div_o       (dc_div),
      .md_fn_o        (dc_md_fn),
      .is_csr_o       (dc_csr),
      .csr_write_o    (dc_csr_write),
      .csr_fn_o       (dc_csr_fn),
      .is_ecall_o     (dc_ecall),
      .is_ebreak_o    (dc_ebreak),
      .is_mret_o      (dc_mret),
      .is_wfi_o       (dc_wfi),
      .is_fence_o     (dc_fence),
      .is_fence_i_o   (dc_fence_i),
      .is_vec_o       (dc_vec),
      .is_vec_mem_o   (dc_vec_mem),
      .is_vec_cfg_o   (dc_vec_cfg),
      .is_vec_scalar_o(dc_vec_scalar),
      .illegal_o      (dc_illegal)
  );

  // ---------------------------------------------------------------- ID exceptions
  assign id_target = id_pc_q + dc_imm;

  reg       id_exc;
  reg [4:0] id_cause;

  always @(*) begin
    id_exc   = 1'b1;
    id_cause = EXC_ILLEGAL;
    if (id_fault_q) begin
      id_cause = EXC_INSN_ACCESS;
    end else if (dc_illegal || (dc_csr && dc_csr_illegal)) begin
      id_cause = EXC_ILLEGAL;
    end else if (dc_ecall) begin
      id_cause = priv_m ? EXC_ECALL_M : EXC_ECALL_U;
    end else if (dc_ebreak) begin
      id_cause = EXC_BREAKPOINT;
    end else if (dc_jal && id_target[1]) begin
      id_cause = EXC_INSN_MISALIGN;
    end else begin
      id_exc = 1'b0;
    end
  end

  // ---------------------------------------------------------------- direct branch prediction
  wire id_pred_taken = dc_branch && id_count_q[1] && !id_target[1];
  // The exception decode stays off this path: a redirect for an instruction
  // that traps only fetches a wrong path, which its trap discards.
  assign id_redirect = id_valid_q && !id_redir_done_q && (dc_jal || id_pred_taken);

  // ---------------------------------------------------------------- register read
  wire [63:0] rf_rs1;
  wire [63:0] rf_rs2;
  wire        wb_rf_we;
  wire [ 4:0] wb_rf_rd;
  wire [63:0] wb_rf_data;

  nk_core_regfile u_regfile (
      .clk_i      (clk_i),
      .rs1_i      (dc_rs1),
      .rs2_i      (dc_rs2),
      .rs1_data_o (rf_rs1),
      .rs2_data_o (rf_rs2),
      .wb_we_i    (wb_rf_we),
      .wb_rd_i    (wb_rf_rd),
      .wb_data_i  (wb_rf_data),
      .late_we_i  (late_we),
      .late_rd_i  (late_rd),
      .late_data_i(late_data)
  );

  // ---------------------------------------------------------------- hazards and operand sources
  wire id_use1 = dc_use_rs1 && !id_exc && (dc_rs1 != 5'd0);
  wire id_use2 = dc_use_rs2 && !id_exc && (dc_rs2 != 5'd0);
  wire id_wr = dc_write_rd && !id_exc && (dc_rd != 5'd0);
  wire id_fast = !(dc_branch || dc_jalr || dc_mul || dc_div);

  // Writers in EX, MEM and WB: match, slow, destination
  wire [6:0] ex_writer = {ex_valid_q && ex_wr_q, ex_slow_q, ex_rd_q};
  wire [6:0] mem_writer = {mem_valid_q && mem_wr_q, mem_slow_q, mem_rd_q};
  wire [5:0] wb_writer = {
    wb_valid_q && wb_wr_q && ((wb_late_q && !wb_commit) || (wb_async_q && !wb_issued_q)), wb_rd_q
  };

  function [2:0] src_check;
    input [4:0] r;
    input fast;
    input [6:0] ex_w;
    input [6:0] mem_w;
    input mem_moves;
    input [5:0] wb_w;
    input [31:0] vector_busy;
    input [31:0] load_busy;
    input [31:0] load_due;
    input [31:0] load_now;
    begin
      if (ex_w[6] && (ex_w[4:0] == r)) begin
        src_check = {ex_w[5], SRC_MEM};
      end else if (mem_w[6] && (mem_w[4:0] == r)) begin
        src_check = {mem_w[5], mem_moves ? SRC_WB : SRC_MEM};
      end else if (wb_w[5] && (wb_w[4:0] == r)) begin
        src_check = {1'b1, SRC_RF};
      end else if (vector_busy[r]) begin
        src_check = {1'b1, SRC_RF};
      end else if (load_busy[r] && !load_now[r]) begin
        src_check = (load_due[r] && fast) ? {1'b0, SRC_LD} : {1'b1, SRC_RF};
      end else begin
        src_check = {1'b0, SRC_RF};
      end
    end
  endfunction

  wire [2:0] id_chk1 = src_check(
      dc_rs1, id_fast, ex_writer, mem_writer, mem_go, wb_writer, vr_busy, lt_busy, lt_due, lt_now
  );
  wire [2:0] id_chk2 = src_check(
      dc_rs2, id_fast, ex_writer, mem_writer, mem_go, wb_writer, vr_busy, lt_busy, lt_due, lt_now
  );

  wire id_waw = id_wr && (
                (ex_valid_q && ex_wr_q && ex_async_q && (ex_rd_q == dc_rd)) ||
                (mem_valid_q && mem_wr_q && mem_async_q && (mem_rd_q == dc_rd)) ||
                (wb_valid_q && wb_wr_q && wb_async_q && !wb_issued_q && (wb_rd_q == dc_rd)) ||
                vr_busy[dc_rd] ||
                (lt_busy[dc_rd] && !lt_due[dc_rd] && !lt_now[dc_rd]));

  wire id_stall = (id_use1 && id_chk1[2]) || (id_use2 && id_chk2[2]) || id_waw;

  assign id_go    = id_valid_q && !id_stall && ex_ready;
  assign id_ready = !id_valid_q || id_go;

  // ---------------------------------------------------------------- control word
  wire [NK_CTL_W-1:0] id_ctl;

  assign id_ctl[NK_CTL_LOAD]          = dc_load && !id_exc;
  assign id_ctl[NK_CTL_STORE]         = dc_store && !id_exc;
  assign id_ctl[NK_CTL_AMO]           = dc_amo && !id_exc;
  assign id_ctl[NK_CTL_AMO_FN_LSB+:5] = dc_amo_fn;
  assign id_ctl[NK_CTL_SIZE_LSB+:2]   = dc_size;
  assign id_ctl[NK_CTL_UNSIGNED]      = dc_unsigned;
  assign id_ctl[NK_CTL_CSR]           = dc_csr && !id_exc;
  assign id_ctl[NK_CTL_CSR_WRITE]     = dc_csr_write;
  assign id_ctl[NK_CTL_CSR_FN_LSB+:2] = dc_csr_fn;
  assign id_ctl[NK_CTL_MRET]          = dc_mret && !id_exc;
  assign id_ctl[NK_CTL_WFI]           = dc_wfi && !id_exc;
  assign id_ctl[NK_CTL_FENCE]         = dc_fence && !id_exc;
  assign id_ctl[NK_CTL_FENCE_I]       = dc_fence_i && !id_exc;
  assign id_ctl[NK_CTL_VEC]           = dc_vec && !id_exc;
  assign id_ctl[NK_CTL_VEC_MEM]       = dc_vec_mem && !id_exc;
  assign id_ctl[NK_CTL_VEC_CFG]       = dc_vec_cfg && !id_exc;
  assign id_ctl[NK_CTL_VEC_SCALAR]    = dc_vec_scalar && !id_exc;
  assign id_ctl[NK_CTL_MUL]           = dc_mul && !id_exc;

  // ==========================================================================
  // EX: ALU, branch resolution, address generation, multiply and divide
  // ==========================================================================

  wire [        63:0] ex_pc;
  wire [        31:0] ex_insn;
  wire [NK_CTL_W-1:0] ex_ctl;
  wire [        63:0] ex_result;
  wire [        63:0] ex_data;
  wire                ex_exc;
  wire [         4:0] ex_cause;
  wire                mul_s2_en;
  wire [        63:0] mul_result;

  nk_core_ex u_ex (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .id_go_i      (id_go),
      .mem_ready_i  (mem_ready),
      .id_pc_i      (id_pc_q),
      .id_insn_i    (id_insn_q),
      .id_ctl_i     (id_ctl),
      .id_wr_i      (id_wr),
      .id_rd_i      (dc_rd),
      .id_slow_i    (dc_mul || dc_csr || dc_vec_cfg || dc_load || dc_amo || dc_vec_scalar),
      .id_async_i   (dc_load || dc_amo || dc_vec_scalar),
      .id_rs1_i     (rf_rs1),
      .id_rs2_i     (rf_rs2),
      .id_src1_i    (id_use1 ? id_chk1[1:0] : SRC_RF),
      .id_src2_i    (id_use2 ? id_chk2[1:0] : SRC_RF),
      .id_imm_i     (dc_imm[31:0]),
      .id_alu_fn_i  (dc_alu_fn),
      .id_alu_alt_i (dc_alu_alt),
      .id_alu_word_i(dc_alu_word),
      .id_a_pc_i    (dc_a_pc),
      .id_a_zero_i  (dc_a_zero),
      .id_b_imm_i   (dc_b_imm),
      .id_branch_i  (dc_branch && !id_exc),
      .id_jal_i     (dc_jal && !id_exc),
      .id_jalr_i    (dc_jalr && !id_exc),
      .id_mul_i     (dc_mul && !id_exc),
      .id_div_i     (dc_div && !id_exc),
      .id_md_fn_i   (dc_md_fn),
      .id_pred_i    (id_pred_taken),
      .id_count_i   (id_count_q),
      .id_exc_i     (id_exc),
      .id_cause_i   (id_cause),
      .mem_result_i (mem_result_q),
      .wb_result_i  (wb_result_q),
      .due_data_i   (due_data),
      .mul_s2_en_i  (mul_s2_en),
      .mul_result_o (mul_result),
      .ex_valid_o   (ex_valid_q),
      .ex_wr_o      (ex_wr_q),
      .ex_rd_o      (ex_rd_q),
      .ex_slow_o    (ex_slow_q),
      .ex_async_o   (ex_async_q),
      .ex_branch_o  (ex_branch_q),
      .ex_jalr_o    (ex_jalr_q),
      .ex_go_o      (ex_go),
      .ex_ready_o   (ex_ready),
      .redirect_o   (ex_redirect),
      .redirect_pc_o(ex_redirect_pc),
      .bht_we_o     (bht_we),
      .bht_index_o  (bht_index),
      .bht_count_o  (bht_count),
      .ex_pc_o      (ex_pc),
      .ex_insn_o    (ex_insn),
      .ex_ctl_o     (ex_ctl),
      .ex_result_o  (ex_result),
      .ex_data_o    (ex_data),
      .ex_exc_o     (ex_exc),
      .ex_cause_o   (ex_cause)
  );

  // ==========================================================================
  // MEM and WB: access checks, commit, traps, CSRs, vector dispatch
  // ==========================================================================

  wire                  req_valid;
  wire [   NK_OP_W-1:0] req_op;
  wire [ NK_SIZE_W-1:0] req_size;
  wire [NK_PADDR_W-1:0] req_addr;
  wire [          63:0] req_wdata;
  wire [           4:0] req_rd;
  wire                  req_unsigned;
  wire                  req_check;
  wire                  resv_clear;
  wire                  vec_result_set;

  nk_core_commit u_commit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hart_id_i       (hart_id_i),
      .mtip_i          (mtip_i),
      .msip_i          (msip_i),
      .meip_i          (meip_i),
      .barrier_evt_i   (barrier_evt_i),
      .icache_inv_i    (icache_inv_i),
      .id_csr_addr_i   (id_insn_q[31:20]),
      .id_csr_write_i  (dc_csr_write),
      .id_csr_illegal_o(dc_csr_illegal),
      .ex_go_i         (ex_go),
      .ex_pc_i         (ex_pc),
      .ex_insn_i       (ex_insn),
      .ex_ctl_i        (ex_ctl),
      .ex_wr_i         (ex_wr_q),
      .ex_rd_i         (ex_rd_q),
      .ex_slow_i       (ex_slow_q),
      .ex_async_i      (ex_async_q),
      .ex_result_i     (ex_result),
      .ex_data_i       (ex_data),
      .ex_exc_i        (ex_exc),
      .ex_cause_i      (ex_cause),
      .mul_s2_en_o     (mul_s2_en),
      .mul_result_i    (mul_result),
      .mem_valid_o     (mem_valid_q),
      .mem_wr_o        (mem_wr_q),
      .mem_rd_o        (mem_rd_q),
      .mem_slow_o      (mem_slow_q),
      .mem_async_o     (mem_async_q),
      .mem_go_o        (mem_go),
      .mem_ready_o     (mem_ready),
      .mem_result_o    (mem_result_q),
      .wb_valid_o      (wb_valid_q),
      .wb_wr_o         (wb_wr_q),
      .wb_rd_o         (wb_rd_q),
      .wb_late_o       (wb_late_q),
      .wb_async_o      (wb_async_q),
      .wb_issued_o     (wb_issued_q),
      .wb_commit_o     (wb_commit),
      .wb_result_o     (wb_result_q),
      .flush_o         (flush),
      .flush_pc_o      (flush_pc),
      .fence_i_inval_o (fence_i_inval),
      .priv_m_o        (priv_m),
      .dpriv_m_o       (dpriv_m),
      .vs_on_o         (vs_on),
      .tw_o            (tw),
      .mem_defer_o     (mem_defer),
      .pmp_cfg_o       (pmp_cfg_o),
      .pmp_addr_o      (pmp_addr_o),
      .pmp_mask_o      (pmp_mask),
      .rf_we_o         (wb_rf_we),
      .rf_rd_o         (wb_rf_rd),
      .rf_data_o       (wb_rf_data),
      .req_valid_o     (req_valid),
      .req_op_o        (req_op),
      .req_size_o      (req_size),
      .req_addr_o      (req_addr),
      .req_wdata_o     (req_wdata),
      .req_rd_o        (req_rd),
      .req_unsigned_o  (req_unsigned),
      .req_check_o     (req_check),
      .pend_kill_o     (pend_kill),
      .resv_clear_o    (resv_clear),
      .vec_result_set_o(vec_result_set),
      .lsu_m_hs_i      (lsu_m_hs),
      .lsu_pend_i      (lsu_pend),
      .lsu_pend_shown_i(lsu_pend_shown),
      .lsu_pend_hs_i   (lsu_pend_hs),
      .lt_empty_i      (lt_empty),
      .st_zero_i       (st_zero),
      .resv_valid_i    (resv_valid),
      .resv_addr_i     (resv_addr),
      .dreq_fault_i    (dreq_fault_i),
      .vd_valid_o      (vd_valid_o),
      .vd_insn_o       (vd_insn_o),
      .vd_rs1_o        (vd_rs1_o),
      .vd_rs2_o        (vd_rs2_o),
      .vd_ready_i      (vd_ready_i),
      .vd_illegal_i    (vd_illegal_i),
      .vd_vl_i         (vd_vl_i),
      .vc_valid_o      (vc_valid_o),
      .vc_addr_o       (vc_addr_o),
      .vc_op_o         (vc_op_o),
      .vc_operand_o    (vc_operand_o),
      .vc_ready_i      (vc_ready_i),
      .vc_rdata_i      (vc_rdata_i),
      .vm_chk_valid_i  (vm_chk_valid_i),
      .vm_chk_fault_i  (vm_chk_fault_i),
      .vm_chk_cause_i  (vm_chk_cause_i),
      .vm_chk_tval_i   (vm_chk_tval_i),
      .vm_ld_pending_i (vm_ld_pending_i),
      .vm_st_pending_i (vm_st_pending_i),
      .trc_valid_o     (trc_valid_o),
      .trc_pc_o        (trc_pc_o),
      .trc_insn_o      (trc_insn_o),
      .trc_trap_o      (trc_trap_o),
      .trc_intr_o      (trc_intr_o),
      .trc_cause_o     (trc_cause_o),
      .trc_tval_o      (trc_tval_o),
      .trc_rd_we_o     (trc_rd_we_o),
      .trc_rd_data_o   (trc_rd_data_o),
      .trc_rd_late_o   (trc_rd_late_o)
  );

  // Load table and data port
  // ==========================================================================

  nk_core_lsu u_lsu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .m_valid_i      (req_valid),
      .m_op_i         (req_op),
      .m_size_i       (req_size),
      .m_addr_i       (req_addr),
      .m_wdata_i      (req_wdata),
      .m_rd_i         (req_rd),
      .m_unsigned_i   (req_unsigned),
      .m_check_i      (req_check),
      .m_defer_i      (mem_defer),
      .m_hs_o         (lsu_m_hs),
      .pend_o         (lsu_pend),
      .pend_shown_o   (lsu_pend_shown),
      .pend_hs_o      (lsu_pend_hs),
      .pend_kill_i    (pend_kill),
      .hold_i         (hold_i),
      .vm_ld_pending_i(vm_ld_pending_i),
      .vm_st_pending_i(vm_st_pending_i),
      .vm_ld_lo_i     (vm_ld_lo_i),
      .vm_ld_hi_i     (vm_ld_hi_i),
      .vm_st_lo_i     (vm_st_lo_i),
      .vm_st_hi_i     (vm_st_hi_i),
      .dreq_valid_o   (dreq_valid_o),
      .dreq_ready_i   (dreq_ready_i),
      .dreq_op_o      (dreq_op_o),
      .dreq_size_o    (dreq_size_o),
      .dreq_addr_o    (dreq_addr_o),
      .dreq_wdata_o   (dreq_wdata_o),
      .dreq_id_o      (dreq_id_o),
      .dreq_check_o   (dreq_check_o),
      .dreq_fault_i   (dreq_fault_i),
      .drsp_valid_i   (drsp_valid_i),
      .drsp_store_i   (drsp_store_i),
      .drsp_id_i      (drsp_id_i),
      .drsp_data_i    (drsp_data_i),
      .drsp_err_i     (drsp_err_i),
      .dgrant_i       (dgrant_i),
      .dgrant_id_i    (dgrant_id_i),
      .vr_valid_i     (vr_valid_i),
      .vr_ready_o     (vr_ready_o),
      .vr_rd_i        (vr_rd_i),
      .vr_data_i      (vr_data_i),
      .vr_set_i       (vec_result_set),
      .vr_set_rd_i    (wb_rd_q),
      .busy_mask_o    (lt_busy),
      .due_mask_o     (lt_due),
      .now_mask_o     (lt_now),
      .vr_mask_o      (vr_busy),
      .late_we_o      (late_we),
      .late_rd_o      (late_rd),
      .late_data_o    (late_data),
      .due_data_o     (due_data),
      .lt_empty_o     (lt_empty),
      .st_zero_o      (st_zero),
      .idle_o         (lsu_idle),
      .st_pending_o   (core_st_pending_o),
      .resv_valid_o   (resv_valid),
      .resv_addr_o    (resv_addr),
      .resv_clear_i   (resv_clear)
  );

  // ---------------------------------------------------------------- partition hold
  reg held_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else begin
      held_q <= hold_i && lsu_idle && !refill_busy;
    end
  end

  assign held_o           = hold_i && held_q;

  assign priv_u_o         = !dpriv_m;

  // ==========================================================================
  // Retire trace
  // ==========================================================================

  assign trc_rd_o         = wb_rd_q;
  assign trc_mem_addr_o   = wb_result_q[NK_PADDR_W-1:0];
  assign trc_late_valid_o = late_we;
  assign trc_late_rd_o    = late_rd;
  assign trc_late_data_o  = late_data;

endmodule
