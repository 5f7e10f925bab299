// ============================================================================
// nk_core_commit.v : core MEM and WB stages, traps and CSRs
// ============================================================================

module nk_core_commit (
    clk_i,
    rst_ni,
    hart_id_i,
    mtip_i,
    msip_i,
    meip_i,
    barrier_evt_i,
    icache_inv_i,
    id_csr_addr_i,
    id_csr_write_i,
    id_csr_illegal_o,
    ex_go_i,
    ex_pc_i,
    ex_insn_i,
    ex_ctl_i,
    ex_wr_i,
    ex_rd_i,
    ex_slow_i,
    ex_async_i,
    ex_result_i,
    ex_data_i,
    ex_exc_i,
    ex_cause_i,
    mul_s2_en_o,
    mul_result_i,
    mem_valid_o,
    mem_wr_o,
    mem_rd_o,
    mem_slow_o,
    mem_async_o,
    mem_go_o,
    mem_ready_o,
    mem_result_o,
    wb_valid_o,
    wb_wr_o,
    wb_rd_o,
    wb_late_o,
    wb_async_o,
    wb_issued_o,
    wb_commit_o,
    wb_result_o,
    flush_o,
    flush_pc_o,
    fence_i_inval_o,
    priv_m_o,
    dpriv_m_o,
    vs_on_o,
    tw_o,
    mem_defer_o,
    pmp_cfg_o,
    pmp_addr_o,
    pmp_mask_o,
    rf_we_o,
    rf_rd_o,
    rf_data_o,
    req_valid_o,
    req_op_o,
    req_size_o,
    req_addr_o,
    req_wdata_o,
    req_rd_o,
    req_unsigned_o,
    req_check_o,
    pend_kill_o,
    resv_clear_o,
    vec_result_set_o,
    lsu_m_hs_i,
    lsu_pend_i,
    lsu_pend_shown_i,
    lsu_pend_hs_i,
    lt_empty_i,
    st_zero_i,
    resv_valid_i,
    resv_addr_i,
    dreq_fault_i,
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
    vm_chk_valid_i,
    vm_chk_fault_i,
    vm_chk_cause_i,
    vm_chk_tval_i,
    vm_ld_pending_i,
    vm_st_pending_i,
    trc_valid_o,
    trc_pc_o,
    trc_insn_o,
    trc_trap_o,
    trc_intr_o,
    trc_cause_o,
    trc_tval_o,
    trc_rd_we_o,
    trc_rd_data_o,
    trc_rd_late_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_core.vh"

  localparam PMP_ENTRIES = 8;
  localparam PA_W = 38;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_HART_W-1:0] hart_id_i;
  input wire mtip_i;
  input wire msip_i;
  input wire meip_i;
  input wire barrier_evt_i;
  input wire icache_inv_i;
  input wire [11:0] id_csr_addr_i;
  input wire id_csr_write_i;
  output wire id_csr_illegal_o;
  input wire ex_go_i;
  input wire [63:0] ex_pc_i;
  input wire [31:0] ex_insn_i;
  input wire [NK_CTL_W-1:0] ex_ctl_i;
  input wire ex_wr_i;
  input wire [4:0] ex_rd_i;
  input wire ex_slow_i;
  input wire ex_async_i;
  input wire [63:0] ex_result_i;
  input wire [63:0] ex_data_i;
  input wire ex_exc_i;
  input wire [4:0] ex_cause_i;
  output wire mul_s2_en_o;
  input wire [63:0] mul_result_i;
  output wire mem_valid_o;
  output wire mem_wr_o;
  output wire [4:0] mem_rd_o;
  output wire mem_slow_o;
  output wire mem_async_o;
  output wire mem_go_o;
  output wire mem_ready_o;
  output wire [63:0] mem_result_o;
  output wire wb_valid_o;
  output wire wb_wr_o;
  output wire [4:0] wb_rd_o;
  output wire wb_late_o;
  output wire wb_async_o;
  output wire wb_issued_o;
  output wire wb_commit_o;
  output wire [63:0] wb_result_o;
  output wire flush_o;
  output wire [63:0] flush_pc_o;
  output wire fence_i_inval_o;
  output wire priv_m_o;
  output wire dpriv_m_o;
  output wire vs_on_o;
  output wire tw_o;
  output wire mem_defer_o;
  output wire [PMP_ENTRIES*8-1:0] pmp_cfg_o;
  output wire [PMP_ENTRIES*PA_W-1:0] pmp_addr_o;
  output wire [PMP_ENTRIES*PA_W-1:0] pmp_mask_o;
  output wire rf_we_o;
  output wire [4:0] rf_rd_o;
  output wire [63:0] rf_data_o;
  output wire req_valid_o;
  output reg [NK_OP_W-1:0] req_op_o;
  output wire [NK_SIZE_W-1:0] req_size_o;
  output wire [NK_PADDR_W-1:0] req_addr_o;
  output wire [63:0] req_wdata_o;
  output wire [4:0] req_rd_o;
  output wire req_unsigned_o;
  output wire req_check_o;
  output wire pend_kill_o;
  output wire resv_clear_o;
  output wire vec_result_set_o;
  input wire lsu_m_hs_i;
  input wire lsu_pend_i;
  input wire lsu_pend_shown_i;
  input wire lsu_pend_hs_i;
  input wire lt_empty_i;
  input wire st_zero_i;
  input wire resv_valid_i;
  input wire [NK_PADDR_W-1:0] resv_addr_i;
  input wire dreq_fault_i;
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
  input wire vm_chk_valid_i;
  input wire vm_chk_fault_i;
  input wire [3:0] vm_chk_cause_i;
  input wire [63:0] vm_chk_tval_i;
  input wire vm_ld_pending_i;
  input wire vm_st_pending_i;
  output wire trc_valid_o;
  output wire [63:0] trc_pc_o;
  output wire [31:0] trc_insn_o;
  output wire trc_trap_o;
  output wire trc_intr_o;
  output wire [63:0] trc_cause_o;
  output wire [63:0] trc_tval_o;
  output wire trc_rd_we_o;
  output wire [63:0] trc_rd_data_o;
  output wire trc_rd_late_o;

  // ==========================================================================
  // MEM: PMP, tile port request
  // ==========================================================================

  reg                 mem_valid_q;
  reg                 mem_wr_q;
  reg  [         4:0] mem_rd_q;
  reg                 mem_slow_q;
  reg                 mem_async_q;
  reg                 mem_late_q;
  reg  [NK_CTL_W-1:0] mem_ctl_q;
  reg                 mem_exc_q;
  reg  [         4:0] mem_cause_q;
  reg  [        63:0] mem_pc_q;
  reg  [        31:0] mem_insn_q;
  reg  [        63:0] mem_result_q;
  reg  [        63:0] mem_data_q;

  wire                wb_ready;
  wire                mem_go = mem_valid_q && wb_ready;
  wire                mem_ready = !mem_valid_q || mem_go;
  wire                flush;
  wire                dpriv_m;

  // ---------------------------------------------------------------- access checks
  wire                mem_load = mem_ctl_q[NK_CTL_LOAD];
  wire                mem_store = mem_ctl_q[NK_CTL_STORE];
  wire                mem_amo = mem_ctl_q[NK_CTL_AMO];
  wire [         4:0] mem_amo_fn = mem_ctl_q[NK_CTL_AMO_FN_LSB+:5];
  wire                mem_mem_op = mem_load || mem_store || mem_amo;
  wire                mem_lr = mem_amo && (mem_amo_fn == AMO_LR);
  wire                mem_sc = mem_amo && (mem_amo_fn == AMO_SC);
  wire                mem_rd_access = mem_load || (mem_amo && !mem_sc);
  wire                mem_wr_access = mem_store || (mem_amo && !mem_lr);
  wire                mem_hole = (mem_result_q[63:NK_PADDR_W] != {(64 - NK_PADDR_W) {1'b0}});
  wire                pmp_allow;

  nk_core_pmp u_pmp (
      .addr_i   (mem_result_q[NK_PADDR_W-1:2]),
      .read_i   (mem_rd_access),
      .write_i  (mem_wr_access),
      .exec_i   (1'b0),
      .priv_m_i (dpriv_m),
      .cfg_i    (pmp_cfg_o),
      .pmpaddr_i(pmp_addr_o),
      .mask_i   (pmp_mask_o),
      .allow_o  (pmp_allow)
  );

  wire mem_access_fault = mem_mem_op && !mem_exc_q && (mem_hole || !pmp_allow);
  wire mem_sc_fail = mem_sc && !(resv_valid_i && (resv_addr_i == mem_result_q[NK_PADDR_W-1:0]));
  wire mem_exc = mem_exc_q || mem_access_fault;
  wire [4:0] mem_cause = mem_exc_q ? mem_cause_q :
                         (mem_load || mem_lr) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;

  // ---------------------------------------------------------------- request fields
  always @(*) begin
    if (mem_load) begin
      req_op_o = NK_OP_READ;
    end else if (mem_store) begin
      req_op_o = NK_OP_WRITE;
    end else begin
      case (mem_amo_fn)
        AMO_LR:   req_op_o = NK_OP_LR;
        AMO_SC:   req_op_o = NK_OP_SC;
        AMO_SWAP: req_op_o = NK_OP_AMOSWAP;
        AMO_ADD:  req_op_o = NK_OP_AMOADD;
        AMO_XOR:  req_op_o = NK_OP_AMOXOR;
        AMO_AND:  req_op_o = NK_OP_AMOAND;
        AMO_OR:   req_op_o = NK_OP_AMOOR;
        AMO_MIN:  req_op_o = NK_OP_AMOMIN;
        AMO_MAX:  req_op_o = NK_OP_AMOMAX;
        AMO_MINU: req_op_o = NK_OP_AMOMINU;
        default:  req_op_o = NK_OP_AMOMAXU;
      endcase
    end
  end

  // An SC that fails here is still shown to the tile port, marked check
  // only, because its access faults come before its result.
  wire [63:0] mem_lanes = mem_data_q << {mem_result_q[2:0], 3'b000};

  assign req_valid_o    = mem_valid_q && mem_mem_op && !mem_exc && mem_go && !flush;
  assign req_size_o     = {1'b0, mem_ctl_q[NK_CTL_SIZE_LSB+:2]};
  assign req_addr_o     = mem_result_q[NK_PADDR_W-1:0];
  assign req_wdata_o    = mem_lanes;
  assign req_rd_o       = mem_wr_q ? mem_rd_q : 5'd0;
  assign req_unsigned_o = mem_ctl_q[NK_CTL_UNSIGNED];
  assign req_check_o    = mem_sc_fail;

  // ==========================================================================
  // WB: commit, traps, CSRs, vector dispatch
  // ==========================================================================

  reg                 wb_valid_q;
  reg                 wb_wr_q;
  reg  [         4:0] wb_rd_q;
  reg                 wb_late_q;
  reg                 wb_async_q;
  reg                 wb_issued_q;
  reg  [NK_CTL_W-1:0] wb_ctl_q;
  reg                 wb_lr_q;
  reg                 wb_sc_q;
  reg                 wb_sc_fail_q;
  reg                 wb_exc_q;
  reg  [         4:0] wb_cause_q;
  reg                 wb_dispatch_shown_q;
  reg                 wb_dispatch_done_q;
  reg                 wb_dispatch_illegal_q;
  reg                 wb_vcsr_shown_q;
  reg                 wb_vcsr_done_q;
  reg                 wb_check_done_q;
  reg                 wb_check_fault_q;
  reg  [         3:0] wb_check_cause_q;
  reg  [        63:0] wb_check_tval_q;
  reg  [        63:0] wb_pc_q;
  reg  [        31:0] wb_insn_q;
  reg  [        63:0] wb_result_q;
  reg  [        63:0] wb_data_q;
  reg  [        63:0] wb_vec_value_q;

  wire                wb_load = wb_ctl_q[NK_CTL_LOAD];
  wire                wb_csr = wb_ctl_q[NK_CTL_CSR];
  wire                wb_csr_write = wb_ctl_q[NK_CTL_CSR_WRITE];
  wire [         1:0] wb_csr_fn = wb_ctl_q[NK_CTL_CSR_FN_LSB+:2];
  wire                wb_mret = wb_ctl_q[NK_CTL_MRET];
  wire                wb_wfi = wb_ctl_q[NK_CTL_WFI];
  wire                wb_fence = wb_ctl_q[NK_CTL_FENCE];
  wire                wb_fence_i = wb_ctl_q[NK_CTL_FENCE_I];
  wire                wb_vec = wb_ctl_q[NK_CTL_VEC];
  wire                wb_vec_mem = wb_ctl_q[NK_CTL_VEC_MEM];
  wire                wb_vec_cfg = wb_ctl_q[NK_CTL_VEC_CFG];
  wire                wb_vec_scalar = wb_ctl_q[NK_CTL_VEC_SCALAR];
  wire                wb_commit;

  // ---------------------------------------------------------------- CSR file
  wire [        63:0] csr_rdata;
  wire                csr_vec;
  wire                trap;
  wire                trap_intr;
  wire [         4:0] trap_code;
  wire [        63:0] trap_tval;
  wire [        63:0] trap_target;
  wire [        63:0] mepc;
  wire                irq_pending;
  wire [         4:0] irq_code;
  wire                wake;
  wire                vec_accept;

  nk_core_csr u_csr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .hart_id_i    (hart_id_i),
      .id_addr_i    (id_csr_addr_i),
      .id_write_i   (id_csr_write_i),
      .id_illegal_o (id_csr_illegal_o),
      .wb_addr_i    (wb_insn_q[31:20]),
      .wb_write_i   (wb_commit && wb_csr && wb_csr_write),
      .wb_fn_i      (wb_csr_fn),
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
      .mret_i       (wb_commit && wb_mret),
      .mepc_o       (mepc),
      .mtip_i       (mtip_i),
      .msip_i       (msip_i),
      .meip_i       (meip_i),
      .barrier_evt_i(barrier_evt_i),
      .irq_pending_o(irq_pending),
      .irq_code_o   (irq_code),
      .wake_o       (wake),
      .priv_m_o     (priv_m_o),
      .dpriv_m_o    (dpriv_m),
      .vs_on_o      (vs_on_o),
      .tw_o         (tw_o),
      .pmp_cfg_o    (pmp_cfg_o),
      .pmp_addr_o   (pmp_addr_o),
      .pmp_mask_o   (pmp_mask_o)
  );

  // ---------------------------------------------------------------- interrupt and trap decision
  // An instruction that has shown a request or a dispatch is never
  // pre-empted, and WFI retires before the interrupt that woke it.
  wire wb_started = wb_issued_q || lsu_pend_shown_i || wb_dispatch_shown_q || wb_dispatch_done_q ||
                    wb_vcsr_shown_q || wb_vcsr_done_q;
  wire irq_take = wb_valid_q && irq_pending && !wb_started && !wb_wfi;

  // After a partition commit invalidates the cache, the instruction at WB
  // and every younger one were fetched from lines checked under the old
  // table. The first one that has not started is dropped like an interrupted
  // one and fetched again from its own PC.
  reg inv_replay_q;
  wire replay = wb_valid_q && inv_replay_q && !wb_started && !irq_take;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_replay_q <= 1'b0;
    end else if (icache_inv_i) begin
      inv_replay_q <= 1'b1;
    end else if (flush) begin
      inv_replay_q <= 1'b0;
    end
  end

  wire dispatch_trap = wb_dispatch_done_q && wb_dispatch_illegal_q;
  wire check_trap = wb_check_done_q && wb_check_fault_q;
  wire exc_now = wb_exc_q || dispatch_trap || check_trap;

  assign trap = wb_valid_q && (irq_take || (exc_now && !replay));
  assign trap_intr = irq_take;
  assign trap_code = irq_take ? irq_code :
                     wb_exc_q ? wb_cause_q :
                     dispatch_trap ? EXC_ILLEGAL : {1'b0, wb_check_cause_q};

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
                     dispatch_trap ? {32'd0, wb_insn_q} :
                     wb_check_tval_q;

  // ---------------------------------------------------------------- WB hold
  wire fence_wait = (wb_fence || wb_fence_i) &&
                    !(lt_empty_i && st_zero_i && !vm_ld_pending_i && !vm_st_pending_i);
  wire vec_wait = wb_vec && (!wb_dispatch_done_q || (wb_vec_mem && !wb_check_done_q));
  wire vcsr_wait = wb_csr && csr_vec && !wb_vcsr_done_q;
  wire wb_hold = wb_valid_q && !trap && !replay &&
                 (lsu_pend_i || fence_wait || (wb_wfi && !wake) || vec_wait || vcsr_wait);
  wire wb_leave = wb_valid_q && !wb_hold;

  assign wb_commit = wb_leave && !trap && !replay;
  assign wb_ready  = !wb_valid_q || !wb_hold;

  // ---------------------------------------------------------------- WB redirect
  wire refetch = wb_commit && (wb_fence_i || (wb_csr && wb_csr_write));

  assign flush = wb_leave && (trap || replay || wb_mret || refetch);
  assign flush_pc_o = trap ? trap_target : replay ? wb_pc_q : wb_mret ? mepc : (wb_pc_q + 64'd4);
  assign fence_i_inval_o = wb_commit && wb_fence_i;

  // ---------------------------------------------------------------- vector dispatch
  assign vd_valid_o      = wb_valid_q && wb_vec && !wb_exc_q && !wb_dispatch_done_q && !irq_take &&
                           !replay;
  assign vd_insn_o = wb_insn_q;
  assign vd_rs1_o = wb_result_q;
  assign vd_rs2_o = wb_data_q;

  wire dispatch_hs = vd_valid_o && vd_ready_i;
  assign vec_accept = dispatch_hs && !vd_illegal_i;

  assign vc_valid_o = wb_valid_q && wb_csr && csr_vec && !wb_exc_q && !wb_vcsr_done_q &&
                      !irq_take && !replay;
  assign vc_addr_o = wb_insn_q[31:20];
  assign vc_op_o = wb_csr_write ? wb_csr_fn : 2'd0;
  assign vc_operand_o = wb_result_q;

  wire check_take = vm_chk_valid_i && wb_valid_q && wb_vec_mem && !wb_check_done_q &&
                    ((wb_dispatch_done_q && !wb_dispatch_illegal_q) || vec_accept);

  // ---------------------------------------------------------------- register write
  reg [63:0] wb_value;

  always @(*) begin
    if (wb_ctl_q[NK_CTL_MUL]) begin
      wb_value = mul_result_i;
    end else if (wb_csr) begin
      wb_value = csr_vec ? wb_vec_value_q : csr_rdata;
    end else if (wb_vec_cfg) begin
      wb_value = wb_vec_value_q;
    end else if (wb_sc_q) begin
      wb_value = 64'd1;
    end else begin
      wb_value = wb_result_q;
    end
  end

  assign rf_we_o   = wb_commit && wb_wr_q && (!wb_async_q || (wb_sc_q && wb_sc_fail_q));
  assign rf_rd_o   = wb_rd_q;
  assign rf_data_o = wb_value;

  // ---------------------------------------------------------------- EX to MEM register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q <= 1'b0;
      mem_wr_q    <= 1'b0;
      mem_rd_q    <= 5'd0;
      mem_slow_q  <= 1'b0;
      mem_async_q <= 1'b0;
      mem_late_q  <= 1'b0;
      mem_ctl_q   <= {NK_CTL_W{1'b0}};
      mem_exc_q   <= 1'b0;
      mem_cause_q <= 5'd0;
    end else if (flush) begin
      mem_valid_q <= 1'b0;
    end else if (mem_ready) begin
      mem_valid_q <= ex_go_i;
      mem_wr_q    <= ex_wr_i && !ex_exc_i;
      mem_rd_q    <= ex_rd_i;
      mem_slow_q  <= ex_slow_i;
      mem_async_q <= ex_async_i;
      mem_late_q  <= ex_ctl_i[NK_CTL_MUL] || ex_ctl_i[NK_CTL_CSR] || ex_ctl_i[NK_CTL_VEC_CFG];
      mem_ctl_q   <= ex_ctl_i;
      mem_exc_q   <= ex_exc_i;
      mem_cause_q <= ex_cause_i;
    end
  end

  // Data registers are valid only with their stage's valid bit and are not
  // reset.
  wire clk_mem_take;

  nk_clk_gate u_mem_gate (
      .clk_i(clk_i),
      .en_i (mem_ready),
      .clk_o(clk_mem_take)
  );

  always @(posedge clk_mem_take) begin
    mem_pc_q     <= ex_pc_i;
    mem_insn_q   <= ex_insn_i;
    mem_result_q <= ex_result_i;
    mem_data_q   <= ex_data_i;
  end

  // ---------------------------------------------------------------- MEM to WB register
  wire req_fault_mem = lsu_m_hs_i && dreq_fault_i;
  wire req_fault_wb = lsu_pend_hs_i && dreq_fault_i;
  wire [4:0] access_cause = (wb_load || wb_lr_q) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q            <= 1'b0;
      wb_wr_q               <= 1'b0;
      wb_rd_q               <= 5'd0;
      wb_late_q             <= 1'b0;
      wb_async_q            <= 1'b0;
      wb_issued_q           <= 1'b0;
      wb_ctl_q              <= {NK_CTL_W{1'b0}};
      wb_lr_q               <= 1'b0;
      wb_sc_q               <= 1'b0;
      wb_sc_fail_q          <= 1'b0;
      wb_exc_q              <= 1'b0;
      wb_cause_q            <= 5'd0;
      wb_dispatch_shown_q   <= 1'b0;
      wb_dispatch_done_q    <= 1'b0;
      wb_dispatch_illegal_q <= 1'b0;
      wb_vcsr_shown_q       <= 1'b0;
      wb_vcsr_done_q        <= 1'b0;
      wb_check_done_q       <= 1'b0;
      wb_check_fault_q      <= 1'b0;
    end else if (wb_ready) begin
      wb_valid_q <= mem_go && !flush;
      wb_wr_q <= mem_wr_q && !mem_exc;
      wb_rd_q <= mem_rd_q;
      wb_late_q <= mem_late_q;
      wb_async_q <= mem_async_q;
      wb_issued_q <= lsu_m_hs_i && !dreq_fault_i && !mem_sc_fail;
      wb_ctl_q <= mem_ctl_q;
      wb_lr_q <= mem_lr;
      wb_sc_q <= mem_sc;
      wb_sc_fail_q <= mem_sc_fail;
      wb_exc_q <= mem_exc || req_fault_mem;
      wb_cause_q            <= req_fault_mem ? ((mem_load || mem_lr) ? EXC_LOAD_ACCESS :
                                                                       EXC_STORE_ACCESS) :
                                               mem_cause;
      wb_dispatch_shown_q <= 1'b0;
      wb_dispatch_done_q <= 1'b0;
      wb_dispatch_illegal_q <= 1'b0;
      wb_vcsr_shown_q <= 1'b0;
      wb_vcsr_done_q <= 1'b0;
      wb_check_done_q <= 1'b0;
      wb_check_fault_q <= 1'b0;
    end else begin
      if (lsu_pend_hs_i) begin
        wb_issued_q <= !dreq_fault_i && !wb_sc_fail_q;
      end
      if (req_fault_wb) begin
        wb_exc_q   <= 1'b1;
        wb_cause_q <= access_cause;
      end
      if (vd_valid_o) begin
        wb_dispatch_shown_q <= 1'b1;
      end
      if (dispatch_hs) begin
        wb_dispatch_done_q    <= 1'b1;
        wb_dispatch_illegal_q <= vd_illegal_i;
      end
      if (vc_valid_o) begin
        wb_vcsr_shown_q <= 1'b1;
      end
      if (vc_valid_o && vc_ready_i) begin
        wb_vcsr_done_q <= 1'b1;
      end
      if (check_take) begin
        wb_check_done_q  <= 1'b1;
        wb_check_fault_q <= vm_chk_fault_i;
      end
    end
  end

  wire clk_wb_take;

  nk_clk_gate u_wb_gate (
      .clk_i(clk_i),
      .en_i (wb_ready),
      .clk_o(clk_wb_take)
  );

  always @(posedge clk_wb_take) begin
    wb_pc_q     <= mem_pc_q;
    wb_insn_q   <= mem_insn_q;
    wb_result_q <= mem_result_q;
    wb_data_q   <= mem_mem_op ? mem_lanes : mem_data_q;
  end

  always @(posedge clk_i) begin
    if (!wb_ready) begin
      if (dispatch_hs) begin
        wb_vec_value_q <= vd_vl_i;
      end
      if (vc_valid_o && vc_ready_i) begin
        wb_vec_value_q <= vc_rdata_i;
      end
      if (check_take) begin
        wb_check_cause_q <= vm_chk_cause_i;
        wb_check_tval_q  <= vm_chk_tval_i;
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  assign mem_valid_o      = mem_valid_q;
  assign mem_wr_o         = mem_wr_q;
  assign mem_rd_o         = mem_rd_q;
  assign mem_slow_o       = mem_slow_q;
  assign mem_async_o      = mem_async_q;
  assign mem_go_o         = mem_go;
  assign mul_s2_en_o      = mem_go && mem_ctl_q[NK_CTL_MUL];
  assign mem_ready_o      = mem_ready;
  assign mem_result_o     = mem_result_q;
  assign wb_valid_o       = wb_valid_q;
  assign wb_wr_o          = wb_wr_q;
  assign wb_rd_o          = wb_rd_q;
  assign wb_late_o        = wb_late_q;
  assign wb_async_o       = wb_async_q;
  assign wb_issued_o      = wb_issued_q;
  assign wb_commit_o      = wb_commit;
  assign wb_result_o      = wb_result_q;
  assign flush_o          = flush;
  assign dpriv_m_o        = dpriv_m;
  assign mem_defer_o      = irq_pending || inv_replay_q;
  assign pend_kill_o      = irq_take || replay;
  assign resv_clear_o     = (wb_commit && (wb_mret || wb_sc_q)) || trap;
  assign vec_result_set_o = vec_accept && wb_vec_scalar && wb_wr_q;

  assign trc_valid_o      = wb_leave && !replay;
  assign trc_pc_o         = wb_pc_q;
  assign trc_insn_o       = wb_insn_q;
  assign trc_trap_o       = trap;
  assign trc_intr_o       = trap_intr;
  assign trc_cause_o      = {trap_intr, 58'd0, trap_code};
  assign trc_tval_o       = trap_tval;
  assign trc_rd_we_o      = rf_we_o;
  assign trc_rd_data_o    = wb_value;
  assign trc_rd_late_o    = wb_commit && wb_wr_q && wb_async_q && !(wb_sc_q && wb_sc_fail_q);

endmodule
