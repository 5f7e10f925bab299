// ============================================================================
// nk_part.v : partition control and cluster services
// ============================================================================

module nk_part (
    clk_i,
    rst_ni,
    s_axil_awaddr_i,
    s_axil_awprot_i,
    s_axil_awvalid_i,
    s_axil_awready_o,
    s_axil_wdata_i,
    s_axil_wstrb_i,
    s_axil_wvalid_i,
    s_axil_wready_o,
    s_axil_bresp_o,
    s_axil_bvalid_o,
    s_axil_bready_i,
    s_axil_araddr_i,
    s_axil_arprot_i,
    s_axil_arvalid_i,
    s_axil_arready_o,
    s_axil_rdata_o,
    s_axil_rresp_o,
    s_axil_rvalid_o,
    s_axil_rready_i,
    in_flit_valid_i,
    in_flit_i,
    in_credit_valid_o,
    in_credit_vc_o,
    out_flit_valid_o,
    out_flit_o,
    out_credit_valid_i,
    out_credit_vc_i,
    cfg_o,
    mtip_o,
    msip_o,
    meip_o,
    barrier_evt_o,
    boot_addr_o,
    fetch_en_o,
    hold_o,
    icache_inv_o,
    held_i,
    lhm_hold_o,
    lhm_held_i,
    lhm_irq_set_i,
    hist_rdptr_o,
    hist_wrptr_i,
    lhm_reg_valid_o,
    lhm_reg_write_o,
    lhm_reg_addr_o,
    lhm_reg_wdata_o,
    lhm_reg_wstrb_o,
    lhm_reg_ready_i,
    lhm_reg_rdata_i,
    lhm_reg_err_i,
    err_valid_i,
    err_ready_o,
    err_kind_i,
    err_op_i,
    err_node_i,
    err_part_i,
    err_addr_i,
    axi_busy_i,
    irq_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam REPORTERS = NK_TILES + 1;
  localparam REPS = REPORTERS + 1;
  localparam TIME_W = 64;
  localparam STICKY_W = NK_IRQ_SRCS - 1;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_CSR_ADDR_W-1:0] s_axil_awaddr_i;
  input wire [2:0] s_axil_awprot_i;
  input wire s_axil_awvalid_i;
  output wire s_axil_awready_o;
  input wire [31:0] s_axil_wdata_i;
  input wire [3:0] s_axil_wstrb_i;
  input wire s_axil_wvalid_i;
  output wire s_axil_wready_o;
  output wire [1:0] s_axil_bresp_o;
  output wire s_axil_bvalid_o;
  input wire s_axil_bready_i;
  input wire [NK_CSR_ADDR_W-1:0] s_axil_araddr_i;
  input wire [2:0] s_axil_arprot_i;
  input wire s_axil_arvalid_i;
  output wire s_axil_arready_o;
  output wire [31:0] s_axil_rdata_o;
  output wire [1:0] s_axil_rresp_o;
  output wire s_axil_rvalid_o;
  input wire s_axil_rready_i;
  input wire in_flit_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  output wire in_credit_valid_o;
  output wire [NK_VCID_W-1:0] in_credit_vc_o;
  output wire out_flit_valid_o;
  output wire [NK_FLIT_W-1:0] out_flit_o;
  input wire out_credit_valid_i;
  input wire [NK_VCID_W-1:0] out_credit_vc_i;
  output wire [NK_CFG_W-1:0] cfg_o;
  output wire [NK_HARTS-1:0] mtip_o;
  output wire [NK_HARTS-1:0] msip_o;
  output wire [NK_HARTS-1:0] meip_o;
  output wire [NK_HARTS-1:0] barrier_evt_o;
  output wire [NK_HARTS*NK_PADDR_W-1:0] boot_addr_o;
  output wire [NK_HARTS-1:0] fetch_en_o;
  output wire [NK_TILES-1:0] hold_o;
  output wire [NK_TILES-1:0] icache_inv_o;
  input wire [NK_TILES-1:0] held_i;
  output wire lhm_hold_o;
  input wire lhm_held_i;
  input wire [STICKY_W-1:0] lhm_irq_set_i;
  output wire [31:0] hist_rdptr_o;
  input wire [31:0] hist_wrptr_i;
  output wire lhm_reg_valid_o;
  output wire lhm_reg_write_o;
  output wire [NK_CSR_ADDR_W-1:0] lhm_reg_addr_o;
  output wire [31:0] lhm_reg_wdata_o;
  output wire [3:0] lhm_reg_wstrb_o;
  input wire lhm_reg_ready_i;
  input wire [31:0] lhm_reg_rdata_i;
  input wire lhm_reg_err_i;
  input wire [REPORTERS-1:0] err_valid_i;
  output wire [REPORTERS-1:0] err_ready_o;
  input wire [REPORTERS*NK_ERR_KIND_W-1:0] err_kind_i;
  input wire [REPORTERS*NK_OP_W-1:0] err_op_i;
  input wire [REPORTERS*NK_NODE_W-1:0] err_node_i;
  input wire [REPORTERS*NK_PART_W-1:0] err_part_i;
  input wire [REPORTERS*NK_PADDR_W-1:0] err_addr_i;
  input wire [NK_PARTS-1:0] axi_busy_i;
  output wire irq_o;

  // ==========================================================================
  // Configuration port
  // ==========================================================================

  wire                     cr_valid;
  wire                     cr_write;
  wire [NK_CSR_ADDR_W-1:0] cr_addr;
  wire [             31:0] cr_wdata;
  wire [              3:0] cr_wstrb;
  wire                     cr_ready;
  wire [             31:0] cr_rdata;
  wire                     cr_err;

  nk_part_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .cr_valid_o      (cr_valid),
      .cr_write_o      (cr_write),
      .cr_addr_o       (cr_addr),
      .cr_wdata_o      (cr_wdata),
      .cr_wstrb_o      (cr_wstrb),
      .cr_ready_i      (cr_ready),
      .cr_rdata_i      (cr_rdata),
      .cr_err_i        (cr_err)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  wire                            tbl_hit;
  wire [                    31:0] tbl_rdata;
  wire                            tbl_we;
  wire                            commit_busy;
  wire [              TIME_W-1:0] mtime;
  wire [     NK_HARTS*TIME_W-1:0] mtimecmp;
  wire                            mtime_we;
  wire                            mtime_hi;
  wire [                    31:0] prescale;
  wire [         NK_IRQ_SRCS-1:0] irq_status;
  wire [            STICKY_W-1:0] irq_clear_cfg;
  wire [            STICKY_W-1:0] irq_clear_hart;
  wire [         NK_IRQ_SRCS-1:0] irq_enable;
  wire [         NK_IRQ_SRCS-1:0] safe_enable;
  wire [                     3:0] err_count;
  wire [                     7:0] err_dropped;
  wire [       NK_ERR_KIND_W-1:0] log_kind;
  wire [             NK_OP_W-1:0] log_op;
  wire [           NK_NODE_W-1:0] log_node;
  wire [           NK_PART_W-1:0] log_part;
  wire [          NK_PADDR_W-1:0] log_addr;
  wire                            err_pop;
  wire [NK_BARRIERS*NK_HARTS-1:0] barrier_mask;
  wire                            barrier_we;

  nk_part_regs u_regs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cr_valid_i     (cr_valid),
      .cr_write_i     (cr_write),
      .cr_addr_i      (cr_addr),
      .cr_wdata_i     (cr_wdata),
      .cr_wstrb_i     (cr_wstrb),
      .cr_ready_o     (cr_ready),
      .cr_rdata_o     (cr_rdata),
      .cr_err_o       (cr_err),
      .tbl_hit_i      (tbl_hit),
      .tbl_rdata_i    (tbl_rdata),
      .tbl_we_o       (tbl_we),
      .commit_busy_i  (commit_busy),
      .mtime_i        (mtime),
      .mtime_we_o     (mtime_we),
      .mtime_hi_o     (mtime_hi),
      .prescale_o     (prescale),
      .irq_status_i   (irq_status),
      .irq_clear_o    (irq_clear_cfg),
      .irq_enable_o   (irq_enable),
      .safe_enable_o  (safe_enable),
      .err_count_i    (err_count),
      .err_dropped_i  (err_dropped),
      .err_kind_i     (log_kind),
      .err_op_i       (log_op),
      .err_node_i     (log_node),
      .err_part_i     (log_part),
      .err_addr_i     (log_addr),
      .err_pop_o      (err_pop),
      .barrier_mask_i (barrier_mask),
      .barrier_we_o   (barrier_we),
      .fetch_en_o     (fetch_en_o),
      .boot_addr_o    (boot_addr_o),
      .lhm_reg_valid_o(lhm_reg_valid_o),
      .lhm_reg_write_o(lhm_reg_write_o),
      .lhm_reg_addr_o (lhm_reg_addr_o),
      .lhm_reg_wdata_o(lhm_reg_wdata_o),
      .lhm_reg_wstrb_o(lhm_reg_wstrb_o),
      .lhm_reg_ready_i(lhm_reg_ready_i),
      .lhm_reg_rdata_i(lhm_reg_rdata_i),
      .lhm_reg_err_i  (lhm_reg_err_i)
  );

  nk_part_commit u_commit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (tbl_we),
      .addr_i      (cr_addr),
      .wr_data_i   (cr_wdata),
      .wr_strb_i   (cr_wstrb),
      .rd_hit_o    (tbl_hit),
      .rd_data_o   (tbl_rdata),
      .held_i      (held_i),
      .lhm_held_i  (lhm_held_i),
      .axi_busy_i  (axi_busy_i),
      .busy_o      (commit_busy),
      .cfg_o       (cfg_o),
      .hold_o      (hold_o),
      .lhm_hold_o  (lhm_hold_o),
      .icache_inv_o(icache_inv_o)
  );

  // ==========================================================================
  // Timers, barriers and the mesh endpoint
  // ==========================================================================

  wire                     cmp_we;
  wire [    NK_HART_W-1:0] cmp_hart;
  wire [              1:0] cmp_half;
  wire [       TIME_W-1:0] cmp_data;
  wire                     msip_we;
  wire [    NK_HART_W-1:0] msip_hart;
  wire                     msip_data;
  wire [     NK_HARTS-1:0] msip;
  wire                     arrive;
  wire [              2:0] arrive_group;
  wire [    NK_HART_W-1:0] arrive_hart;
  wire                     ep_rep_valid;
  wire                     ep_rep_ready;
  wire [NK_ERR_KIND_W-1:0] ep_rep_kind;
  wire [      NK_OP_W-1:0] ep_rep_op;
  wire [    NK_NODE_W-1:0] ep_rep_node;
  wire [    NK_PART_W-1:0] ep_rep_part;
  wire [   NK_PADDR_W-1:0] ep_rep_addr;

  nk_part_timer u_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .prescale_i  (prescale),
      .mtime_we_i  (mtime_we),
      .mtime_hi_i  (mtime_hi),
      .mtime_data_i(cr_wdata),
      .mtime_strb_i(cr_wstrb),
      .cmp_we_i    (cmp_we),
      .cmp_hart_i  (cmp_hart),
      .cmp_half_i  (cmp_half),
      .cmp_data_i  (cmp_data),
      .msip_we_i   (msip_we),
      .msip_hart_i (msip_hart),
      .msip_data_i (msip_data),
      .mtime_o     (mtime),
      .mtimecmp_o  (mtimecmp),
      .msip_o      (msip),
      .mtip_o      (mtip_o)
  );

  nk_part_barrier u_barrier (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .mask_we_i     (barrier_we),
      .mask_group_i  (cr_addr[4:2]),
      .mask_data_i   (cr_wdata[NK_HARTS-1:0]),
      .mask_strb_i   (cr_wstrb[1:0]),
      .arrive_i      (arrive),
      .arrive_group_i(arrive_group),
      .arrive_hart_i (arrive_hart),
      .mask_o        (barrier_mask),
      .event_o       (barrier_evt_o)
  );

  nk_part_ep u_ep (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .in_flit_valid_i   (in_flit_valid_i),
      .in_flit_i         (in_flit_i),
      .in_credit_valid_o (in_credit_valid_o),
      .in_credit_vc_o    (in_credit_vc_o),
      .out_flit_valid_o  (out_flit_valid_o),
      .out_flit_o        (out_flit_o),
      .out_credit_valid_i(out_credit_valid_i),
      .out_credit_vc_i   (out_credit_vc_i),
      .tile_part_i       (cfg_o[NK_CFG_TILE_PART_LSB+:NK_TILES*NK_PART_W]),
      .safety_i          (cfg_o[NK_CFG_SAFETY_LSB+:NK_PART_W]),
      .mtime_i           (mtime),
      .mtimecmp_i        (mtimecmp),
      .msip_i            (msip),
      .barrier_mask_i    (barrier_mask),
      .irq_status_i      (irq_status),
      .hist_wrptr_i      (hist_wrptr_i),
      .hist_rdptr_o      (hist_rdptr_o),
      .cmp_we_o          (cmp_we),
      .cmp_hart_o        (cmp_hart),
      .cmp_half_o        (cmp_half),
      .cmp_data_o        (cmp_data),
      .msip_we_o         (msip_we),
      .msip_hart_o       (msip_hart),
      .msip_data_o       (msip_data),
      .arrive_o          (arrive),
      .arrive_group_o    (arrive_group),
      .arrive_hart_o     (arrive_hart),
      .safe_clear_o      (irq_clear_hart),
      .rep_valid_o       (ep_rep_valid),
      .rep_ready_i       (ep_rep_ready),
      .rep_kind_o        (ep_rep_kind),
      .rep_op_o          (ep_rep_op),
      .rep_node_o        (ep_rep_node),
      .rep_part_o        (ep_rep_part),
      .rep_addr_o        (ep_rep_addr)
  );

  assign msip_o = msip;

  // ==========================================================================
  // Error log
  // ==========================================================================

  wire [REPS-1:0] log_ready;

  nk_part_errlog u_errlog (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rep_valid_i({ep_rep_valid, err_valid_i}),
      .rep_ready_o(log_ready),
      .rep_kind_i ({ep_rep_kind, err_kind_i}),
      .rep_op_i   ({ep_rep_op, err_op_i}),
      .rep_node_i ({ep_rep_node, err_node_i}),
      .rep_part_i ({ep_rep_part, err_part_i}),
      .rep_addr_i ({ep_rep_addr, err_addr_i}),
      .pop_i      (err_pop),
      .count_o    (err_count),
      .dropped_o  (err_dropped),
      .kind_o     (log_kind),
      .op_o       (log_op),
      .node_o     (log_node),
      .part_o     (log_part),
      .addr_o     (log_addr)
  );

  assign err_ready_o  = log_ready[REPORTERS-1:0];
  assign ep_rep_ready = log_ready[REPS-1];

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  reg  [ STICKY_W-1:0] sticky_q;
  reg                  irq_q;
  reg  [ NK_HARTS-1:0] meip_q;
  reg  [ NK_HARTS-1:0] meip_d;
  wire [ STICKY_W-1:0] sticky_clear;
  wire [NK_PART_W-1:0] safety;

  assign sticky_clear = irq_clear_cfg | irq_clear_hart;
  assign irq_status   = {sticky_q, err_count != 4'd0};
  assign safety       = cfg_o[NK_CFG_SAFETY_LSB+:NK_PART_W];

  always @(*) begin : safety_harts
    integer h;
    for (h = 0; h < NK_HARTS; h = h + 1) begin
      meip_d[h] = (cfg_o[NK_CFG_TILE_PART_LSB+h*NK_PART_W+:NK_PART_W] == safety) &&
                  (|(irq_status & safe_enable));
    end
  end

  // A set in the same cycle as a clear wins, so no event is lost.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sticky_q <= {STICKY_W{1'b0}};
      irq_q    <= 1'b0;
      meip_q   <= {NK_HARTS{1'b0}};
    end else begin
      sticky_q <= (sticky_q & ~sticky_clear) | lhm_irq_set_i;
      irq_q    <= |(irq_status & irq_enable);
      meip_q   <= meip_d;
    end
  end

  assign irq_o  = irq_q;
  assign meip_o = meip_q;

endmodule
