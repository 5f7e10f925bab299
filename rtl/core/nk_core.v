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

  // ---------------------------------------------------------------- operand sources
  localparam [1:0] SRC_RF = 2'd0;
  localparam [1:0] SRC_MEM = 2'd1;
  localparam [1:0] SRC_WB = 2'd2;
  localparam [1:0] SRC_LD = 2'd3;

  // ---------------------------------------------------------------- exception causes
  localparam [4:0] EXC_INSN_MISALIGN = 5'd0;
  localparam [4:0] EXC_INSN_ACCESS = 5'd1;
  localparam [4:0] EXC_ILLEGAL = 5'd2;
  localparam [4:0] EXC_BREAKPOINT = 5'd3;
  localparam [4:0] EXC_LOAD_MISALIGN = 5'd4;
  localparam [4:0] EXC_LOAD_ACCESS = 5'd5;
  localparam [4:0] EXC_STORE_MISALIGN = 5'd6;
  localparam [4:0] EXC_STORE_ACCESS = 5'd7;
  localparam [4:0] EXC_ECALL_U = 5'd8;
  localparam [4:0] EXC_ECALL_M = 5'd11;

  // ---------------------------------------------------------------- AMO function codes
  localparam [4:0] AMO_LR = 5'b00010;
  localparam [4:0] AMO_SC = 5'b00011;
  localparam [4:0] AMO_SWAP = 5'b00001;
  localparam [4:0] AMO_ADD = 5'b00000;
  localparam [4:0] AMO_XOR = 5'b00100;
  localparam [4:0] AMO_AND = 5'b01100;
  localparam [4:0] AMO_OR = 5'b01000;
  localparam [4:0] AMO_MIN = 5'b10000;
  localparam [4:0] AMO_MAX = 5'b10100;
  localparam [4:0] AMO_MINU = 5'b11000;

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
  input wire [NK_PADDR_W-1:0] vm_chk_tval_i;
  output wire [PMP_ENTRIES*8-1:0] pmp_cfg_o;
  output wire [PMP_ENTRIES*PA_W-1:0] pmp_addr_o;
  output wire priv_u_o;
  input wire vm_ld_pending_i;
  input wire vm_st_pending_i;
  input wire [NK_PADDR_W-1:0] vm_ld_lo_i;
  input wire [NK_PADDR_W-1:0] vm_ld_hi_i;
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

  wire                        wb_ready;
  wire                        mem_go;
  wire                        ex_go;
  wire                        ex_ready;
  wire                        id_go;
  wire                        id_ready;

  wire                        priv_m;
  wire                        dpriv_m;
  wire                        vs_on;
  wire                        tw;
  wire                        irq_pending;
  wire [                 4:0] irq_code;
  wire                        wake;
  wire [                63:0] trap_target;
  wire [                63:0] mepc;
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

  reg                         bht_we_q;
  reg  [           BHT_W-1:0] bht_index_q;
  reg  [                 1:0] bht_count_q;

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
      redirect_pc_q <= 64'd0;
    end else begin
      flush_q       <= flush;
      ex_redirect_q <= ex_redirect && !flush;
      redirect_pc_q <= flush ? flush_pc : ex_redirect_pc;
    end
  end

  wire        fe_redirect = flush_q || ex_redirect_q || id_redirect;
  wire [63:0] fe_redirect_pc = (flush_q || ex_redirect_q) ? redirect_pc_q : id_target;

  // A wrong-path line is not refilled while a branch or JALR in EX may still
  // redirect fetch.
  reg         ex_valid_q;
  reg         ex_branch_q;
  reg         ex_jalr_q;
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
      .bht_we_i     (bht_we_q),
      .bht_index_i  (bht_index_q),
      .bht_count_i  (bht_count_q),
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
      id_pc_q         <= 64'd0;
      id_insn_q       <= 32'd0;
      id_fault_q      <= 1'b0;
      id_count_q      <= 2'd0;
      id_redir_done_q <= 1'b0;
    end else if (flush || flush_q || ex_redirect || ex_redirect_q) begin
      id_valid_q      <= 1'b0;
      id_redir_done_q <= 1'b0;
    end else if (id_ready) begin
      id_valid_q      <= if_valid && !id_redirect;
      id_pc_q         <= if_pc;
      id_insn_q       <= if_fault ? 32'd0 : if_insn;
      id_fault_q      <= if_fault;
      id_count_q      <= if_count;
      id_redir_done_q <= 1'b0;
    end else if (id_redirect) begin
      id_redir_done_q <= 1'b1;
    end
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
  // Stage registers below are declared ahead of their pipeline sections.
  reg        ex_wr_q;
  reg  [4:0] ex_rd_q;
  reg        ex_slow_q;
  reg        ex_async_q;
  reg        mem_valid_q;
  reg        mem_wr_q;
  reg  [4:0] mem_rd_q;
  reg        mem_slow_q;
  reg        mem_async_q;
  reg        wb_valid_q;
  reg        wb_wr_q;
  reg  [4:0] wb_rd_q;
  reg        wb_late_q;
  reg        wb_async_q;
  reg        wb_issued_q;
  wire       wb_commit;

  wire       id_use1 = dc_use_rs1 && !id_exc && (dc_rs1 != 5'd0);
  wire       id_use2 = dc_use_rs2 && !id_exc && (dc_rs2 != 5'd0);
  wire       id_wr = dc_write_rd && !id_exc && (dc_rd != 5'd0);
  wire       id_fast = !(dc_branch || dc_jalr || dc_mul || dc_div);

  function [2:0] src_check;
    input [4:0] r;
    input fast;
    reg ex_hit;
    reg mem_hit;
    reg wb_hit;
    begin
      ex_hit  = ex_valid_q && ex_wr_q && (ex_rd_q == r);
      mem_hit = mem_valid_q && mem_wr_q && (mem_rd_q == r);
      wb_hit  = wb_valid_q && wb_wr_q && (wb_rd_q == r);
      if (ex_hit) begin
        src_check = {ex_slow_q, SRC_MEM};
      end else if (mem_hit) begin
        src_check = {mem_slow_q, mem_go ? SRC_WB : SRC_MEM};
      end else if (wb_hit && ((wb_late_q && !wb_commit) || (wb_async_q && !wb_issued_q))) begin
        src_check = {1'b1, SRC_RF};
      end else if (vr_busy[r]) begin
        src_check = {1'b1, SRC_RF};
      end else if (lt_busy[r] && !lt_now[r]) begin
        src_check = (lt_due[r] && fast) ? {1'b0, SRC_LD} : {1'b1, SRC_RF};
      end else begin
        src_check = {1'b0, SRC_RF};
      end
    end
  endfunction

  wire [2:0] id_chk1 = src_check(dc_rs1, id_fast);
  wire [2:0] id_chk2 = src_check(dc_rs2, id_fast);

  wire id_waw = id_wr && (
                (ex_valid_q && ex_wr_q && ex_async_q && (ex_rd_q == dc_rd)) ||
                (mem_valid_q && mem_wr_q && mem_async_q && (mem_rd_q == dc_rd)) ||
                (wb_valid_q && wb_wr_q && wb_async_q && !wb_issued_q && (wb_rd_q == dc_rd)) ||
                vr_busy[dc_rd] ||
                (lt_busy[dc_rd] && !lt_due[dc_rd] && !lt_now[dc_rd]));

  wire id_stall = (id_use1 && id_chk1[2]) || (id_use2 && id_chk2[2]) || id_waw;

  assign id_go    = id_valid_q && !id_stall && ex_ready;
  assign id_ready = !id_valid_q || id_go;

  // ==========================================================================
  // EX: ALU, branch resolution, address generation, divider, multiplier
  // ==========================================================================

  reg [63:0] ex_pc_q;
  reg [31:0] ex_insn_q;
  reg [63:0] ex_rs1_q;
  reg [63:0] ex_rs2_q;
  reg [ 1:0] ex_src1_q;
  reg [ 1:0] ex_src2_q;
  reg [63:0] ex_imm_q;
  reg [ 2:0] ex_alu_fn_q;
  reg        ex_alu_alt_q;
  reg        ex_alu_word_q;
  reg        ex_a_pc_q;
  reg        ex_a_zero_q;
  reg        ex_b_imm_q;
  reg        ex_jal_q;
  reg        ex_load_q;
  reg        ex_store_q;
  reg        ex_amo_q;
  reg [ 4:0] ex_amo_fn_q;
  reg [ 1:0] ex_size_q;
  reg        ex_unsigned_q;
  reg        ex_mul_q;
  reg        ex_div_q;
  reg [ 1:0] ex_md_fn_q;
  reg        ex_csr_q;
  reg        ex_csr_write_q;
  reg [ 1:0] ex_csr_fn_q;
  reg        ex_mret_q;
  reg        ex_wfi_q;
  reg        ex_fence_q;
  reg        ex_fence_i_q;
  reg        ex_vec_q;
  reg        ex_vec_mem_q;
  reg        ex_vec_cfg_q;
  reg        ex_vec_scalar_q;
  reg        ex_pred_q;
  reg [ 1:0] ex_count_q;
  reg        ex_exc_q;
  reg [ 4:0] ex_cause_q;
  reg        ex_redir_done_q;
  reg        ex_md_started_q;

  // ---------------------------------------------------------------- MEM and WB results for bypass
  reg [63:0] mem_result_q;
  reg [63:0] wb_result_q;

  // ---------------------------------------------------------------- operands
  reg [63:0] ex_op1;
  reg [63:0] ex_op2;
  reg [63:0] ex_slow1;
  reg [63:0] ex_slow2;

  // Branches, JALR, the multiplier and the divider never take a load result
  // in its return cycle (ID holds them back), so their operands leave out
  // that source and the tile-port response stays off their paths.
  always @(*) begin
    case (ex_src1_q)
      SRC_MEM: ex_slow1 = mem_result_q;
      SRC_WB:  ex_slow1 = wb_result_q;
      default: ex_slow1 = ex_rs1_q;
    endcase
    case (ex_src2_q)
      SRC_MEM: ex_slow2 = mem_result_q;
      SRC_WB:  ex_slow2 = wb_result_q;
      default: ex_slow2 = ex_rs2_q;
    endcase
    ex_op1 = (ex_src1_q == SRC_LD) ? due_data : ex_slow1;
    ex_op2 = (ex_src2_q == SRC_LD) ? due_data : ex_slow2;
  end

  wire [63:0] alu_a = ex_a_zero_q ? 64'd0 : ex_a_pc_q ? ex_pc_q : ex_op1;
  wire [63:0] alu_b = ex_b_imm_q ? ex_imm_q : ex_op2;
  wire [63:0] alu_result;
  wire        br_taken;

  nk_core_alu u_alu (
      .fn_i       (ex_alu_fn_q),
      .alt_i      (ex_alu_alt_q),
      .word_i     (ex_alu_word_q),
      .a_i        (alu_a),
      .b_i        (alu_b),
      .result_o   (alu_result),
      .cmp_a_i    (ex_slow1),
      .cmp_b_i    (ex_slow2),
      .cmp_fn_i   (ex_insn_q[14:12]),
      .cmp_taken_o(br_taken)
  );

  // ---------------------------------------------------------------- branch resolution
  // The ALU adds the branch or JAL target (PC plus offset) and the JALR
  // target (rs1 plus offset); neither instruction has another use for it.
  wire [63:0] ex_target = alu_result;
  wire [63:0] ex_link = {ex_pc_q[63:2] + 62'd1, ex_pc_q[1:0]};
  wire [63:0] jalr_target = alu_result & ~64'd1;
  wire        br_misalign = ex_branch_q && br_taken && ex_target[1];
  wire        jr_misalign = ex_jalr_q && jalr_target[1];
  wire        br_wrong = ex_branch_q && (br_taken != ex_pred_q) && !br_misalign;

  assign ex_redirect    = ex_valid_q && !ex_exc_q && !ex_redir_done_q &&
                          (br_wrong || (ex_jalr_q && !jr_misalign));
  assign ex_redirect_pc = ex_jalr_q ? jalr_target : (br_taken ? ex_target : ex_link);

  // ---------------------------------------------------------------- memory address checks
  reg ex_addr_misalign;

  always @(*) begin
    case (ex_size_q)
      2'd0:    ex_addr_misalign = 1'b0;
      2'd1:    ex_addr_misalign = alu_result[0];
      2'd2:    ex_addr_misalign = (alu_result[1:0] != 2'b00);
      default: ex_addr_misalign = (alu_result[2:0] != 3'b000);
    endcase
  end

  wire       ex_lr = ex_amo_q && (ex_amo_fn_q == AMO_LR);
  wire       ex_mem_op = ex_load_q || ex_store_q || ex_amo_q;
  wire       ex_mem_mis = ex_mem_op && ex_addr_misalign;

  reg        ex_exc;
  reg  [4:0] ex_cause;

  always @(*) begin
    ex_exc   = ex_exc_q;
    ex_cause = ex_cause_q;
    if (!ex_exc_q) begin
      if (br_misalign || jr_misalign) begin
        ex_exc   = 1'b1;
        ex_cause = EXC_INSN_MISALIGN;
      end else if (ex_mem_mis) begin
        ex_exc   = 1'b1;
        ex_cause = (ex_load_q || ex_lr) ? EXC_LOAD_MISALIGN : EXC_STORE_MISALIGN;
      end
    end
  end

  // ---------------------------------------------------------------- multiplier and divider
  wire md_busy;
  wire md_done;
  wire [63:0] md_result;
  wire md_start = ex_valid_q && (ex_mul_q || ex_div_q) && !ex_exc_q && !md_busy && !ex_md_started_q;

  nk_core_muldiv u_muldiv (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (md_start),
      .kill_i  (flush),
      .ack_i   (ex_go),
      .div_i   (ex_div_q),
      .fn_i    (ex_md_fn_q),
      .word_i  (ex_alu_word_q),
      .a_i     (ex_slow1),
      .b_i     (ex_slow2),
      .busy_o  (md_busy),
      .done_o  (md_done),
      .result_o(md_result)
  );

  // ---------------------------------------------------------------- EX result and advance
  reg [63:0] ex_result;

  always @(*) begin
    if (br_misalign || (ex_exc_q && (ex_cause_q == EXC_INSN_MISALIGN))) begin
      ex_result = ex_target;
    end else if (jr_misalign) begin
      ex_result = jalr_target;
    end else if (ex_jal_q || ex_jalr_q) begin
      ex_result = ex_link;
    end else if (ex_div_q || ex_mul_q) begin
      ex_result = md_result;
    end else begin
      ex_result = alu_result;
    end
  end

  wire ex_done = ex_exc_q || !(ex_div_q || ex_mul_q) || md_done;
  wire mem_ready;

  assign ex_go    = ex_valid_q && ex_done && mem_ready;
  assign ex_ready = !ex_valid_q || ex_go;

  // ---------------------------------------------------------------- branch history update
  wire [1:0] bht_up = (ex_count_q == 2'b11) ? 2'b11 : (ex_count_q + 2'b01);
  wire [1:0] bht_down = (ex_count_q == 2'b00) ? 2'b00 : (ex_count_q - 2'b01);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bht_we_q    <= 1'b0;
      bht_index_q <= {BHT_W{1'b0}};
      bht_count_q <= 2'b00;
    end else begin
      bht_we_q    <= ex_go && ex_branch_q && !ex_exc_q && !flush;
      bht_index_q <= ex_pc_q[BHT_W+1:2];
      bht_count_q <= br_taken ? bht_up : bht_down;
    end
  end

  // ---------------------------------------------------------------- ID to EX register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q      <= 1'b0;
      ex_wr_q         <= 1'b0;
      ex_rd_q         <= 5'd0;
      ex_slow_q       <= 1'b0;
      ex_async_q      <= 1'b0;
      ex_pc_q         <= 64'd0;
      ex_insn_q       <= 32'd0;
      ex_rs1_q        <= 64'd0;
      ex_rs2_q        <= 64'd0;
      ex_src1_q       <= SRC_RF;
      ex_src2_q       <= SRC_RF;
      ex_imm_q        <= 64'd0;
      ex_alu_fn_q     <= 3'd0;
      ex_alu_alt_q    <= 1'b0;
      ex_alu_word_q   <= 1'b0;
      ex_a_pc_q       <= 1'b0;
      ex_a_zero_q     <= 1'b0;
      ex_b_imm_q      <= 1'b0;
      ex_branch_q     <= 1'b0;
      ex_jal_q        <= 1'b0;
      ex_jalr_q       <= 1'b0;
      ex_load_q       <= 1'b0;
      ex_store_q      <= 1'b0;
      ex_amo_q        <= 1'b0;
      ex_amo_fn_q     <= 5'd0;
      ex_size_q       <= 2'd0;
      ex_unsigned_q   <= 1'b0;
      ex_mul_q        <= 1'b0;
      ex_div_q        <= 1'b0;
      ex_md_fn_q      <= 2'd0;
      ex_csr_q        <= 1'b0;
      ex_csr_write_q  <= 1'b0;
      ex_csr_fn_q     <= 2'd0;
      ex_mret_q       <= 1'b0;
      ex_wfi_q        <= 1'b0;
      ex_fence_q      <= 1'b0;
      ex_fence_i_q    <= 1'b0;
      ex_vec_q        <= 1'b0;
      ex_vec_mem_q    <= 1'b0;
      ex_vec_cfg_q    <= 1'b0;
      ex_vec_scalar_q <= 1'b0;
      ex_pred_q       <= 1'b0;
      ex_count_q      <= 2'd0;
      ex_exc_q        <= 1'b0;
      ex_cause_q      <= 5'd0;
      ex_redir_done_q <= 1'b0;
      ex_md_started_q <= 1'b0;
    end else if (flush) begin
      ex_valid_q      <= 1'b0;
      ex_redir_done_q <= 1'b0;
      ex_md_started_q <= 1'b0;
    end else if (ex_ready) begin
      ex_valid_q      <= id_go && !ex_redirect;
      ex_wr_q         <= id_wr;
      ex_rd_q         <= dc_rd;
      ex_slow_q       <= dc_csr || dc_vec_cfg || dc_load || dc_amo || dc_vec_scalar;
      ex_async_q      <= dc_load || dc_amo || dc_vec_scalar;
      ex_pc_q         <= id_pc_q;
      ex_insn_q       <= id_insn_q;
      ex_rs1_q        <= rf_rs1;
      ex_rs2_q        <= rf_rs2;
      ex_src1_q       <= id_use1 ? id_chk1[1:0] : SRC_RF;
      ex_src2_q       <= id_use2 ? id_chk2[1:0] : SRC_RF;
      ex_imm_q        <= dc_imm;
      ex_alu_fn_q     <= dc_alu_fn;
      ex_alu_alt_q    <= dc_alu_alt;
      ex_alu_word_q   <= dc_alu_word;
      ex_a_pc_q       <= dc_a_pc;
      ex_a_zero_q     <= dc_a_zero;
      ex_b_imm_q      <= dc_b_imm;
      ex_branch_q     <= dc_branch && !id_exc;
      ex_jal_q        <= dc_jal && !id_exc;
      ex_jalr_q       <= dc_jalr && !id_exc;
      ex_load_q       <= dc_load && !id_exc;
      ex_store_q      <= dc_store && !id_exc;
      ex_amo_q        <= dc_amo && !id_exc;
      ex_amo_fn_q     <= dc_amo_fn;
      ex_size_q       <= dc_size;
      ex_unsigned_q   <= dc_unsigned;
      ex_mul_q        <= dc_mul && !id_exc;
      ex_div_q        <= dc_div && !id_exc;
      ex_md_fn_q      <= dc_md_fn;
      ex_csr_q        <= dc_csr && !id_exc;
      ex_csr_write_q  <= dc_csr_write;
      ex_csr_fn_q     <= dc_csr_fn;
      ex_mret_q       <= dc_mret && !id_exc;
      ex_wfi_q        <= dc_wfi && !id_exc;
      ex_fence_q      <= dc_fence && !id_exc;
      ex_fence_i_q    <= dc_fence_i && !id_exc;
      ex_vec_q        <= dc_vec && !id_exc;
      ex_vec_mem_q    <= dc_vec_mem && !id_exc;
      ex_vec_cfg_q    <= dc_vec_cfg && !id_exc;
      ex_vec_scalar_q <= dc_vec_scalar && !id_exc;
      ex_pred_q       <= id_pred_taken;
      ex_count_q      <= id_count_q;
      ex_exc_q        <= id_exc;
      ex_cause_q      <= id_cause;
      ex_redir_done_q <= 1'b0;
      ex_md_started_q <= 1'b0;
    end else begin
      // Held in EX: capture the forwarded operands now, because their
      // producers may move on before this instruction leaves.
      ex_rs1_q  <= ex_op1;
      ex_rs2_q  <= ex_op2;
      ex_src1_q <= SRC_RF;
      ex_src2_q <= SRC_RF;
      if (ex_redirect) begin
        ex_redir_done_q <= 1'b1;
      end
      if (md_start) begin
        ex_md_started_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // MEM: PMP, tile port request
  // ==========================================================================

  reg [63:0] mem_pc_q;
  reg [31:0] mem_insn_q;
  reg [63:0] mem_data_q;
  reg        mem_load_q;
  reg        mem_store_q;
  reg        mem_amo_q;
  reg [ 4:0] mem_amo_fn_q;
  reg [ 1:0] mem_size_q;
  reg        mem_unsigned_q;
  reg        mem_late_q;
  reg        mem_csr_q;
  reg        mem_csr_write_q;
  reg [ 1:0] mem_csr_fn_q;
  reg        mem_mret_q;
  reg        mem_wfi_q;
  reg        mem_fence_q;
  reg        mem_fence_i_q;
  reg        mem_vec_q;
  reg        mem_vec_mem_q;
  reg        mem_vec_cfg_q;
  reg        mem_vec_scalar_q;
  reg        mem_exc_q;
  reg [ 4:0] mem_cause_q;

  assign mem_go    = mem_valid_q && wb_ready;
  assign mem_ready = !mem_valid_q || mem_go;

  // ---------------------------------------------------------------- access checks
  wire mem_mem_op = mem_load_q || mem_store_q || mem_amo_q;
  wire mem_lr = mem_amo_q && (mem_amo_fn_q == AMO_LR);
  wire mem_sc = mem_amo_q && (mem_amo_fn_q == AMO_SC);
  wire mem_rd_acc = mem_load_q || (mem_amo_q && !mem_sc);
  wire mem_wr_acc = mem_store_q || (mem_amo_q && !mem_lr);
  wire mem_hole = (mem_result_q[63:NK_PADDR_W] != {(64 - NK_PADDR_W) {1'b0}});
  wire pmp_allow;

  nk_core_pmp u_pmp (
      .addr_i   (mem_result_q[NK_PADDR_W-1:2]),
      .read_i   (mem_rd_acc),
      .write_i  (mem_wr_acc),
      .exec_i   (1'b0),
      .priv_m_i (dpriv_m),
      .cfg_i    (pmp_cfg_o),
      .pmpaddr_i(pmp_addr_o),
      .mask_i   (pmp_mask),
      .allow_o  (pmp_allow)
  );

  wire mem_acc_fault = mem_mem_op && !mem_exc_q && (mem_hole || !pmp_allow);
  wire mem_sc_fail = mem_sc && !(resv_valid && (resv_addr == mem_result_q[NK_PADDR_W-1:0]));
  wire mem_exc = mem_exc_q || mem_acc_fault;
  wire [4:0] mem_cause = mem_exc_q ? mem_cause_q :
                         (mem_load_q || mem_lr) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;

  // ---------------------------------------------------------------- request fields
  reg [NK_OP_W-1:0] mem_op;

  always @(*) begin
    if (mem_load_q) begin
      mem_op = NK_OP_READ;
    end else if (mem_store_q) begin
      mem_op = NK_OP_WRITE;
    end else begin
      case (mem_amo_fn_q)
        AMO_LR:   mem_op = NK_OP_LR;
        AMO_SC:   mem_op = NK_OP_SC;
        AMO_SWAP: mem_op = NK_OP_AMOSWAP;
        AMO_ADD:  mem_op = NK_OP_AMOADD;
        AMO_XOR:  mem_op = NK_OP_AMOXOR;
        AMO_AND:  mem_op = NK_OP_AMOAND;
        AMO_OR:   mem_op = NK_OP_AMOOR;
        AMO_MIN:  mem_op = NK_OP_AMOMIN;
        AMO_MAX:  mem_op = NK_OP_AMOMAX;
        AMO_MINU: mem_op = NK_OP_AMOMINU;
        default:  mem_op = NK_OP_AMOMAXU;
      endcase
    end
  end

  // An SC that fails here is still shown to the tile port, marked check
  // only, because its access faults come before its result.
  wire [63:0] mem_lanes = mem_data_q << {mem_result_q[2:0], 3'b000};
  wire mem_req = mem_valid_q && mem_mem_op && !mem_exc && mem_go && !flush;

  // ==========================================================================
  // WB: commit, traps, CSRs, vector dispatch
  // ==========================================================================

  reg [63:0] wb_pc_q;
  reg [31:0] wb_insn_q;
  reg [63:0] wb_data_q;
  reg wb_load_q;
  reg wb_lr_q;
  reg wb_sc_q;
  reg wb_sc_fail_q;
  reg wb_csr_q;
  reg wb_csr_write_q;
  reg [1:0] wb_csr_fn_q;
  reg wb_mret_q;
  reg wb_wfi_q;
  reg wb_fence_q;
  reg wb_fence_i_q;
  reg wb_vec_q;
  reg wb_vec_mem_q;
  reg wb_vec_cfg_q;
  reg wb_vec_scalar_q;
  reg wb_exc_q;
  reg [4:0] wb_cause_q;
  reg wb_vd_shown_q;
  reg wb_vd_done_q;
  reg wb_vd_illegal_q;
  reg [63:0] wb_vec_value_q;
  reg wb_vc_shown_q;
  reg wb_vc_done_q;
  reg wb_chk_q;
  reg wb_chk_fault_q;
  reg [3:0] wb_chk_cause_q;
  reg [NK_PADDR_W-1:0] wb_chk_tval_q;

  // ---------------------------------------------------------------- CSR file
  wire [63:0] csr_rdata;
  wire csr_vec;
  wire trap;
  wire trap_intr;
  wire [4:0] trap_code;
  wire [63:0] trap_tval;
  wire vec_accept;

  nk_core_csr u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hart_id_i    (hart_id_i),
      .id_addr_i    (id_insn_q[31:20]),
      .id_write_i   (dc_csr_write),
      .id_illegal_o (dc_csr_illegal),
      .wb_addr_i    (wb_insn_q[31:20]),
      .wb_write_i   (wb_commit && wb_csr_q && wb_csr_write_q),
      .wb_fn_i      (wb_csr_fn_q),
      .wb_operand_i (wb_result_q),
      .wb_rdata_o   (csr_rdata),
      .wb_vec_o     (csr_vec),
      .vec_dirty_i  (vec_accept),
      .retire_i     (wb_commit),
      .trap_i       (trap),
      .trap_intr_i  (trap_intr),
      .trap_code_i  (trap_code),
      .trap_pc_i    (wb_pc_q[63:2]),
      .trap_tval_i  (trap_tval),
      .trap_target_o(trap_target),
      .mret_i       (wb_commit && wb_mret_q),
      .mepc_o       (mepc),
      .mtip_i       (mtip_i),
      .msip_i       (msip_i),
      .meip_i       (meip_i),
      .barrier_evt_i(barrier_evt_i),
      .irq_pending_o(irq_pending),
      .irq_code_o   (irq_code),
      .wake_o       (wake),
      .priv_m_o     (priv_m),
      .dpriv_m_o    (dpriv_m),
      .vs_on_o      (vs_on),
      .tw_o         (tw),
      .pmp_cfg_o    (pmp_cfg_o),
      .pmp_addr_o   (pmp_addr_o),
      .pmp_mask_o   (pmp_mask)
  );

  // ---------------------------------------------------------------- interrupt and trap decision
  // An instruction that has shown a request or a dispatch is never
  // pre-empted, and WFI retires before the interrupt that woke it.
  wire wb_started = wb_issued_q || lsu_pend_shown || wb_vd_shown_q || wb_vd_done_q ||
                    wb_vc_shown_q || wb_vc_done_q;
  wire irq_take = wb_valid_q && irq_pending && !wb_started && !wb_wfi_q;

  wire vd_trap = wb_vd_done_q && wb_vd_illegal_q;
  wire chk_trap = wb_chk_q && wb_chk_fault_q;
  wire exc_now = wb_exc_q || vd_trap || chk_trap;

  assign trap = wb_valid_q && (irq_take || exc_now);
  assign trap_intr = irq_take;
  assign trap_code = irq_take ? irq_code :
                     wb_exc_q ? wb_cause_q :
                     vd_trap  ? EXC_ILLEGAL : {1'b0, wb_chk_cause_q};

  reg [63:0] exc_tval;

  always @(*) begin
    case (wb_cause_q)
      EXC_INSN_ACCESS, EXC_BREAKPOINT: exc_tval = wb_pc_q;
      EXC_ILLEGAL:                     exc_tval = {32'd0, wb_insn_q};
      EXC_ECALL_U, EXC_ECALL_M:        exc_tval = 64'd0;
      default:                         exc_tval = wb_result_q;
    endcase
  end

  assign trap_tval = irq_take ? 64'd0 :
                     wb_exc_q ? exc_tval :
                     vd_trap  ? {32'd0, wb_insn_q} :
                     {{(64 - NK_PADDR_W) {1'b0}}, wb_chk_tval_q};

  // ---------------------------------------------------------------- WB hold
  wire fence_wait = (wb_fence_q || wb_fence_i_q) &&
                    !(lt_empty && st_zero && !vm_ld_pending_i && !vm_st_pending_i);
  wire vec_wait = wb_vec_q && (!wb_vd_done_q || (wb_vec_mem_q && !wb_chk_q));
  wire vc_wait = wb_csr_q && csr_vec && !wb_vc_done_q;
  wire wb_hold    = wb_valid_q && !trap &&
                    (lsu_pend || fence_wait || (wb_wfi_q && !wake) || vec_wait || vc_wait);
  wire wb_leave = wb_valid_q && !wb_hold;

  assign wb_commit = wb_leave && !trap;
  assign wb_ready  = !wb_valid_q || !wb_hold;

  // ---------------------------------------------------------------- WB redirect
  wire refetch = wb_commit && (wb_fence_i_q || (wb_csr_q && wb_csr_write_q));

  assign flush         = wb_leave && (trap || wb_mret_q || refetch);
  assign flush_pc      = trap ? trap_target : wb_mret_q ? mepc : (wb_pc_q + 64'd4);
  assign fence_i_inval = wb_commit && wb_fence_i_q;

  // ---------------------------------------------------------------- vector dispatch
  assign vd_valid_o    = wb_valid_q && wb_vec_q && !wb_exc_q && !wb_vd_done_q && !irq_take;
  assign vd_insn_o     = wb_insn_q;
  assign vd_rs1_o      = wb_result_q;
  assign vd_rs2_o      = wb_data_q;

  wire vd_hs = vd_valid_o && vd_ready_i;
  assign vec_accept = vd_hs && !vd_illegal_i;

  assign vc_valid_o = wb_valid_q && wb_csr_q && csr_vec && !wb_exc_q && !wb_vc_done_q && !irq_take;
  assign vc_addr_o = wb_insn_q[31:20];
  assign vc_op_o = wb_csr_write_q ? wb_csr_fn_q : 2'd0;
  assign vc_operand_o = wb_result_q;

  wire chk_take = vm_chk_valid_i && wb_valid_q && wb_vec_mem_q && !wb_chk_q &&
                  ((wb_vd_done_q && !wb_vd_illegal_q) || vec_accept);

  // ---------------------------------------------------------------- register write
  reg [63:0] wb_value;

  always @(*) begin
    if (wb_csr_q) begin
      wb_value = csr_vec ? wb_vec_value_q : csr_rdata;
    end else if (wb_vec_cfg_q) begin
      wb_value = wb_vec_value_q;
    end else if (wb_sc_q) begin
      wb_value = 64'd1;
    end else begin
      wb_value = wb_result_q;
    end
  end

  assign wb_rf_we   = wb_commit && wb_wr_q && (!wb_async_q || (wb_sc_q && wb_sc_fail_q));
  assign wb_rf_rd   = wb_rd_q;
  assign wb_rf_data = wb_value;

  // ---------------------------------------------------------------- EX to MEM register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q      <= 1'b0;
      mem_wr_q         <= 1'b0;
      mem_rd_q         <= 5'd0;
      mem_slow_q       <= 1'b0;
      mem_async_q      <= 1'b0;
      mem_late_q       <= 1'b0;
      mem_pc_q         <= 64'd0;
      mem_insn_q       <= 32'd0;
      mem_result_q     <= 64'd0;
      mem_data_q       <= 64'd0;
      mem_load_q       <= 1'b0;
      mem_store_q      <= 1'b0;
      mem_amo_q        <= 1'b0;
      mem_amo_fn_q     <= 5'd0;
      mem_size_q       <= 2'd0;
      mem_unsigned_q   <= 1'b0;
      mem_csr_q        <= 1'b0;
      mem_csr_write_q  <= 1'b0;
      mem_csr_fn_q     <= 2'd0;
      mem_mret_q       <= 1'b0;
      mem_wfi_q        <= 1'b0;
      mem_fence_q      <= 1'b0;
      mem_fence_i_q    <= 1'b0;
      mem_vec_q        <= 1'b0;
      mem_vec_mem_q    <= 1'b0;
      mem_vec_cfg_q    <= 1'b0;
      mem_vec_scalar_q <= 1'b0;
      mem_exc_q        <= 1'b0;
      mem_cause_q      <= 5'd0;
    end else if (flush) begin
      mem_valid_q <= 1'b0;
    end else if (mem_ready) begin
      mem_valid_q      <= ex_go;
      mem_wr_q         <= ex_wr_q && !ex_exc;
      mem_rd_q         <= ex_rd_q;
      mem_slow_q       <= ex_slow_q;
      mem_async_q      <= ex_async_q;
      mem_late_q       <= ex_csr_q || ex_vec_cfg_q;
      mem_pc_q         <= ex_pc_q;
      mem_insn_q       <= ex_insn_q;
      mem_result_q     <= ex_result;
      mem_data_q       <= ex_op2;
      mem_load_q       <= ex_load_q;
      mem_store_q      <= ex_store_q;
      mem_amo_q        <= ex_amo_q;
      mem_amo_fn_q     <= ex_amo_fn_q;
      mem_size_q       <= ex_size_q;
      mem_unsigned_q   <= ex_unsigned_q;
      mem_csr_q        <= ex_csr_q;
      mem_csr_write_q  <= ex_csr_write_q;
      mem_csr_fn_q     <= ex_csr_fn_q;
      mem_mret_q       <= ex_mret_q;
      mem_wfi_q        <= ex_wfi_q;
      mem_fence_q      <= ex_fence_q;
      mem_fence_i_q    <= ex_fence_i_q;
      mem_vec_q        <= ex_vec_q;
      mem_vec_mem_q    <= ex_vec_mem_q;
      mem_vec_cfg_q    <= ex_vec_cfg_q;
      mem_vec_scalar_q <= ex_vec_scalar_q;
      mem_exc_q        <= ex_exc;
      mem_cause_q      <= ex_cause;
    end
  end

  // ---------------------------------------------------------------- MEM to WB register
  wire req_fault_mem = lsu_m_hs && dreq_fault_i;
  wire req_fault_wb = lsu_pend_hs && dreq_fault_i;
  wire [4:0] acc_cause = (wb_load_q || wb_lr_q) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q      <= 1'b0;
      wb_wr_q         <= 1'b0;
      wb_rd_q         <= 5'd0;
      wb_late_q       <= 1'b0;
      wb_async_q      <= 1'b0;
      wb_issued_q     <= 1'b0;
      wb_pc_q         <= 64'd0;
      wb_insn_q       <= 32'd0;
      wb_result_q     <= 64'd0;
      wb_data_q       <= 64'd0;
      wb_load_q       <= 1'b0;
      wb_lr_q         <= 1'b0;
      wb_sc_q         <= 1'b0;
      wb_sc_fail_q    <= 1'b0;
      wb_csr_q        <= 1'b0;
      wb_csr_write_q  <= 1'b0;
      wb_csr_fn_q     <= 2'd0;
      wb_mret_q       <= 1'b0;
      wb_wfi_q        <= 1'b0;
      wb_fence_q      <= 1'b0;
      wb_fence_i_q    <= 1'b0;
      wb_vec_q        <= 1'b0;
      wb_vec_mem_q    <= 1'b0;
      wb_vec_cfg_q    <= 1'b0;
      wb_vec_scalar_q <= 1'b0;
      wb_exc_q        <= 1'b0;
      wb_cause_q      <= 5'd0;
      wb_vd_shown_q   <= 1'b0;
      wb_vd_done_q    <= 1'b0;
      wb_vd_illegal_q <= 1'b0;
      wb_vec_value_q  <= 64'd0;
      wb_vc_shown_q   <= 1'b0;
      wb_vc_done_q    <= 1'b0;
      wb_chk_q        <= 1'b0;
      wb_chk_fault_q  <= 1'b0;
      wb_chk_cause_q  <= 4'd0;
      wb_chk_tval_q   <= {NK_PADDR_W{1'b0}};
    end else if (wb_ready) begin
      wb_valid_q <= mem_go && !flush;
      wb_wr_q <= mem_wr_q && !mem_exc;
      wb_rd_q <= mem_rd_q;
      wb_late_q <= mem_late_q;
      wb_async_q <= mem_async_q;
      wb_issued_q <= lsu_m_hs && !dreq_fault_i && !mem_sc_fail;
      wb_pc_q <= mem_pc_q;
      wb_insn_q <= mem_insn_q;
      wb_result_q <= mem_result_q;
      wb_data_q <= mem_mem_op ? mem_lanes : mem_data_q;
      wb_load_q <= mem_load_q;
      wb_lr_q <= mem_lr;
      wb_sc_q <= mem_sc;
      wb_sc_fail_q <= mem_sc_fail;
      wb_csr_q <= mem_csr_q;
      wb_csr_write_q <= mem_csr_write_q;
      wb_csr_fn_q <= mem_csr_fn_q;
      wb_mret_q <= mem_mret_q;
      wb_wfi_q <= mem_wfi_q;
      wb_fence_q <= mem_fence_q;
      wb_fence_i_q <= mem_fence_i_q;
      wb_vec_q <= mem_vec_q;
      wb_vec_mem_q <= mem_vec_mem_q;
      wb_vec_cfg_q <= mem_vec_cfg_q;
      wb_vec_scalar_q <= mem_vec_scalar_q;
      wb_exc_q <= mem_exc || req_fault_mem;
      wb_cause_q      <= req_fault_mem ? ((mem_load_q || mem_lr) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS) :
                         mem_cause;
      wb_vd_shown_q <= 1'b0;
      wb_vd_done_q <= 1'b0;
      wb_vd_illegal_q <= 1'b0;
      wb_vc_shown_q <= 1'b0;
      wb_vc_done_q <= 1'b0;
      wb_chk_q <= 1'b0;
      wb_chk_fault_q <= 1'b0;
    end else begin
      if (lsu_pend_hs) begin
        wb_issued_q <= !dreq_fault_i && !wb_sc_fail_q;
      end
      if (req_fault_wb) begin
        wb_exc_q   <= 1'b1;
        wb_cause_q <= acc_cause;
      end
      if (vd_valid_o) begin
        wb_vd_shown_q <= 1'b1;
      end
      if (vd_hs) begin
        wb_vd_done_q    <= 1'b1;
        wb_vd_illegal_q <= vd_illegal_i;
        wb_vec_value_q  <= vd_vl_i;
      end
      if (vc_valid_o) begin
        wb_vc_shown_q <= 1'b1;
      end
      if (vc_valid_o && vc_ready_i) begin
        wb_vc_done_q   <= 1'b1;
        wb_vec_value_q <= vc_rdata_i;
      end
      if (chk_take) begin
        wb_chk_q       <= 1'b1;
        wb_chk_fault_q <= vm_chk_fault_i;
        wb_chk_cause_q <= vm_chk_cause_i;
        wb_chk_tval_q  <= vm_chk_tval_i;
      end
    end
  end

  // ==========================================================================
  // Load table and data port
  // ==========================================================================

  nk_core_lsu u_lsu (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (hart_id_i),
      .m_valid_i      (mem_req),
      .m_op_i         (mem_op),
      .m_size_i       ({1'b0, mem_size_q}),
      .m_addr_i       (mem_result_q[NK_PADDR_W-1:0]),
      .m_wdata_i      (mem_lanes),
      .m_rd_i         (mem_wr_q ? mem_rd_q : 5'd0),
      .m_unsigned_i   (mem_unsigned_q),
      .m_check_i      (mem_sc_fail),
      .m_defer_i      (irq_pending),
      .m_hs_o         (lsu_m_hs),
      .pend_o         (lsu_pend),
      .pend_shown_o   (lsu_pend_shown),
      .pend_hs_o      (lsu_pend_hs),
      .pend_kill_i    (irq_take),
      .hold_i         (hold_i),
      .vm_ld_pending_i(vm_ld_pending_i),
      .vm_st_pending_i(vm_st_pending_i),
      .vm_ld_lo_i     (vm_ld_lo_i),
      .vm_ld_hi_i     (vm_ld_hi_i),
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
      .vr_valid_i     (vr_valid_i),
      .vr_ready_o     (vr_ready_o),
      .vr_rd_i        (vr_rd_i),
      .vr_data_i      (vr_data_i),
      .vr_set_i       (vec_accept && wb_vec_scalar_q && wb_wr_q),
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
      .resv_clear_i   (wb_leave && (trap || wb_mret_q || wb_sc_q))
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

  assign trc_valid_o      = wb_leave;
  assign trc_pc_o         = wb_pc_q;
  assign trc_insn_o       = wb_insn_q;
  assign trc_trap_o       = trap;
  assign trc_intr_o       = trap_intr;
  assign trc_cause_o      = {trap_intr, 58'd0, trap_code};
  assign trc_tval_o       = trap_tval;
  assign trc_rd_we_o      = wb_rf_we;
  assign trc_rd_o         = wb_rd_q;
  assign trc_rd_data_o    = wb_value;
  assign trc_rd_late_o    = wb_commit && wb_wr_q && wb_async_q && !(wb_sc_q && wb_sc_fail_q);
  assign trc_mem_addr_o   = wb_result_q[NK_PADDR_W-1:0];
  assign trc_late_valid_o = late_we;
  assign trc_late_rd_o    = late_rd;
  assign trc_late_data_o  = late_data;

endmodule
