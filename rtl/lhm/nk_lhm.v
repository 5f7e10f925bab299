// ============================================================================
// nk_lhm.v : lane health monitor
// ============================================================================

module nk_lhm (
    clk_i,
    rst_ni,
    reg_valid_i,
    reg_write_i,
    reg_addr_i,
    reg_wdata_i,
    reg_wstrb_i,
    reg_ready_o,
    reg_rdata_o,
    reg_err_o,
    cfg_i,
    mtime_i,
    hold_i,
    held_o,
    irq_set_o,
    hist_rdptr_i,
    hist_wrptr_o,
    in_flit_valid_i,
    in_flit_i,
    in_credit_valid_o,
    in_credit_vc_o,
    out_flit_valid_o,
    out_flit_o,
    out_credit_valid_i,
    out_credit_vc_i,
    clk_step_req_o,
    clk_step_o,
    clk_step_ack_i,
    temp_req_o,
    temp_valid_i,
    temp_code_i,
    tst_valid_o,
    tst_cmd_o,
    tst_tile_o,
    tst_slot_o,
    tst_word_o,
    tst_data_o,
    tst_idle_o,
    tst_done_i,
    tst_result_i,
    map_req_o,
    map_copy_o,
    map_from_o,
    map_to_o,
    map_o,
    map_ack_i
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_cfg.vh"
  `include "nk_lhm.vh"

  localparam TIME_W = 64;
  localparam STEPS_W = 18;
  localparam BASE_W = NK_PADDR_W - 4;
  localparam LANES = NK_TILES * NK_LHM_SLOTS;

  input wire clk_i;
  input wire rst_ni;
  input wire reg_valid_i;
  input wire reg_write_i;
  input wire [NK_CSR_ADDR_W-1:0] reg_addr_i;
  input wire [31:0] reg_wdata_i;
  input wire [3:0] reg_wstrb_i;
  output wire reg_ready_o;
  output wire [31:0] reg_rdata_o;
  output wire reg_err_o;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire [TIME_W-1:0] mtime_i;
  input wire hold_i;
  output reg held_o;
  output reg [NK_LHM_IRQS-1:0] irq_set_o;
  input wire [31:0] hist_rdptr_i;
  output wire [31:0] hist_wrptr_o;
  input wire in_flit_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  output wire in_credit_valid_o;
  output wire [NK_VCID_W-1:0] in_credit_vc_o;
  output wire out_flit_valid_o;
  output wire [NK_FLIT_W-1:0] out_flit_o;
  input wire out_credit_valid_i;
  input wire [NK_VCID_W-1:0] out_credit_vc_i;
  output wire clk_step_req_o;
  output wire [NK_LHM_STEP_W-1:0] clk_step_o;
  input wire clk_step_ack_i;
  output wire temp_req_o;
  input wire temp_valid_i;
  input wire [NK_LHM_TEMP_W-1:0] temp_code_i;
  output wire tst_valid_o;
  output wire [NK_TST_CMD_W-1:0] tst_cmd_o;
  output wire [NK_TILE_ID_W-1:0] tst_tile_o;
  output wire [NK_LHM_SLOT_W-1:0] tst_slot_o;
  output wire [NK_TST_WCODE_W-1:0] tst_word_o;
  output wire [63:0] tst_data_o;
  output wire [7:0] tst_idle_o;
  input wire [NK_TILES-1:0] tst_done_i;
  input wire [NK_TILES*NK_TST_RES_W-1:0] tst_result_i;
  output wire [NK_TILES-1:0] map_req_o;
  output wire map_copy_o;
  output wire [NK_LHM_SLOT_W-1:0] map_from_o;
  output wire [NK_LHM_SLOT_W-1:0] map_to_o;
  output wire [NK_LHM_MAP_W-1:0] map_o;
  input wire [NK_TILES-1:0] map_ack_i;

  // ==========================================================================
  // Safety partition settings
  // ==========================================================================

  // Selected from the configuration bus and registered once.
  wire [    NK_PART_W-1:0] cfg_safety = cfg_i[NK_CFG_SAFETY_LSB+:NK_PART_W];
  wire [NK_CFG_PART_W-1:0] cfg_block = cfg_i[cfg_safety*NK_CFG_PART_W+:NK_CFG_PART_W];
  reg  [    NK_PART_W-1:0] safety_q;
  reg                      safety_vc_q;
  reg  [    NK_RATE_W-1:0] rate_q;
  reg  [   NK_BURST_W-1:0] burst_q;
  reg                      rate_en_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safety_q    <= {NK_PART_W{1'b0}};
      safety_vc_q <= 1'b0;
      rate_q      <= {NK_RATE_W{1'b0}};
      burst_q     <= {NK_BURST_W{1'b0}};
      rate_en_q   <= 1'b0;
    end else begin
      safety_q    <= cfg_safety;
      safety_vc_q <= cfg_block[NK_CFG_P_VC];
      rate_q      <= cfg_block[NK_CFG_P_MRATE_LSB+:NK_RATE_W];
      burst_q     <= cfg_block[NK_CFG_P_MBURST_LSB+:NK_BURST_W];
      rate_en_q   <= cfg_block[NK_CFG_P_MEN];
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  wire                         test_en;
  wire [    NK_LHM_PIDX_W-1:0] pat_count;
  wire [                 15:0] tick;
  wire [     NK_LHM_EXP_W-1:0] ivl_min;
  wire [     NK_LHM_EXP_W-1:0] ivl_max;
  wire [    NK_LHM_DEXP_W-1:0] dep_min;
  wire [    NK_LHM_DEXP_W-1:0] dep_max;
  wire [   NK_LHM_CLEAN_W-1:0] clean;
  wire [                  7:0] idle;
  wire [                 15:0] timeout;
  wire [          STEPS_W-1:0] steps;
  wire [         NK_TILES-1:0] tile_en;
  wire                         drain_en;
  wire [           BASE_W-1:0] hist_base;
  wire [    NK_LHM_RING_W-1:0] hist_size;
  wire                         visit_pulse;
  wire                         skip_pulse;
  wire                         drop_pulse;
  wire                         seq_busy;
  wire                         sched_busy;
  wire                         map_busy;
  wire                         sweep_busy;
  wire [    NK_LHM_STEP_W-1:0] cur_step;
  wire [NK_LHM_HIST_CNT_W-1:0] hist_count;
  wire [                  2:0] hist_outstanding;
  wire                         hist_err;
  wire [    NK_LHM_RING_W-1:0] hist_wrptr;
  wire                         hist_err_clr;
  wire                         hist_wp_we;
  wire [    NK_LHM_RING_W-1:0] hist_wp_data;
  wire                         rp_valid;
  wire                         rp_write;
  wire [   NK_LHM_PADDR_W-1:0] rp_addr;
  wire [                 63:0] rp_wdata;
  wire                         rp_ready;
  wire [                 63:0] repo_rdata;
  wire                         lc_valid;
  wire                         lc_write;
  wire [     NK_TILE_ID_W-1:0] lc_tile;
  wire [                 31:0] lc_wdata;
  wire                         lc_ready;
  wire [                 31:0] lc_rdata;
  wire                         lc_err;
  wire                         li_valid;
  wire [    NK_LHM_LANE_W-1:0] li_addr;
  wire                         li_ready;
  wire [        NK_LREC_W-1:0] li_rdata;
  wire                         pc_valid;
  wire                         pc_ready;
  wire                         ck_start;
  wire [                 31:0] repo_status;
  wire                         repo_ok;
  wire [   NK_LREC_SKIP_W-1:0] ut_visits;
  wire [    NK_LREC_DEPTH-1:0] ut_lanes;
  wire                         ut_set;
  wire [    NK_LHM_LANE_W-1:0] ut_lane;
  wire                         pend;
  wire                         ut_irq;

  nk_lhm_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_valid_i       (reg_valid_i),
      .reg_write_i       (reg_write_i),
      .reg_addr_i        (reg_addr_i),
      .reg_wdata_i       (reg_wdata_i),
      .reg_wstrb_i       (reg_wstrb_i),
      .reg_ready_o       (reg_ready_o),
      .reg_rdata_o       (reg_rdata_o),
      .reg_err_o         (reg_err_o),
      .test_en_o         (test_en),
      .pat_count_o       (pat_count),
      .tick_o            (tick),
      .ivl_min_o         (ivl_min),
      .ivl_max_o         (ivl_max),
      .dep_min_o         (dep_min),
      .dep_max_o         (dep_max),
      .clean_o           (clean),
      .idle_o            (idle),
      .timeout_o         (timeout),
      .steps_o           (steps),
      .tile_en_o         (tile_en),
      .drain_en_o        (drain_en),
      .hist_base_o       (hist_base),
      .hist_size_o       (hist_size),
      .visit_i           (visit_pulse),
      .skip_i            (skip_pulse),
      .drop_i            (drop_pulse),
      .visit_busy_i      (seq_busy || sched_busy),
      .map_busy_i        (map_busy),
      .sweep_busy_i      (sweep_busy),
      .cur_step_i        (cur_step),
      .hist_count_i      (hist_count),
      .hist_outstanding_i(hist_outstanding),
      .hist_err_i        (hist_err),
      .hist_wrptr_i      (hist_wrptr),
      .hist_rdptr_i      (hist_rdptr_i),
      .hist_err_clr_o    (hist_err_clr),
      .hist_wp_we_o      (hist_wp_we),
      .hist_wp_data_o    (hist_wp_data),
      .rp_valid_o        (rp_valid),
      .rp_write_o        (rp_write),
      .rp_addr_o         (rp_addr),
      .rp_wdata_o        (rp_wdata),
      .rp_ready_i        (rp_ready),
      .rp_rdata_i        (repo_rdata),
      .lc_valid_o        (lc_valid),
      .lc_write_o        (lc_write),
      .lc_tile_o         (lc_tile),
      .lc_wdata_o        (lc_wdata),
      .lc_ready_i        (lc_ready),
      .lc_rdata_i        (lc_rdata),
      .lc_err_i          (lc_err),
      .li_valid_o        (li_valid),
      .li_addr_o         (li_addr),
      .li_ready_i        (li_ready),
      .li_rdata_i        (li_rdata),
      .pc_valid_o        (pc_valid),
      .pc_ready_i        (pc_ready),
      .ck_start_o        (ck_start),
      .repo_status_i     (repo_status),
      .ut_visits_o       (ut_visits),
      .ut_lanes_o        (ut_lanes),
      .ut_set_i          (ut_set),
      .ut_lane_i         (ut_lane),
      .pend_i            (pend),
      .ut_irq_o          (ut_irq)
  );

  // ==========================================================================
  // Repository
  // ==========================================================================

  wire                      sq_re;
  wire [NK_LHM_PADDR_W-1:0] sq_addr;

  nk_lhm_repo u_repo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sq_re_i   (sq_re),
      .sq_addr_i (sq_addr),
      .rdata_o   (repo_rdata),
      .cf_valid_i(rp_valid),
      .cf_write_i(rp_write),
      .cf_addr_i (rp_addr),
      .cf_wdata_i(rp_wdata),
      .cf_ready_o(rp_ready),
      .ck_start_i(ck_start),
      .ck_count_i(pat_count),
      .ck_status_o(repo_status),
      .ck_ok_o(repo_ok)
  );

  // ==========================================================================
  // Schedule
  // ==========================================================================

  wire [         LANES-1:0] lane_out;
  wire                      hist_space;
  wire                      vs_start;
  wire [  NK_TILE_ID_W-1:0] vs_tile;
  wire [ NK_LHM_SLOT_W-1:0] vs_slot;
  wire [ NK_LHM_PIDX_W-1:0] vs_count;
  wire [ NK_LHM_PIDX_W-1:0] vs_pidx;
  wire [NK_LHM_PADDR_W-1:0] vs_paddr;
  wire                      ve_valid;
  wire [               1:0] ve_outcome;
  wire [ NK_LHM_PIDX_W-1:0] ve_pidx;
  wire [NK_LHM_PADDR_W-1:0] ve_paddr;
  wire                      vs_retest;
  wire                      vs_report;
  wire                      ve_pend;
  wire [ NK_LHM_PIDX_W-1:0] ve_rt_pidx;
  wire [NK_LHM_PADDR_W-1:0] ve_rt_paddr;

  nk_lhm_sched u_sched (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_en_i   (test_en),
      .pat_count_i (pat_count),
      .tick_i      (tick),
      .ivl_min_i   (ivl_min),
      .ivl_max_i   (ivl_max),
      .dep_min_i   (dep_min),
      .dep_max_i   (dep_max),
      .clean_i     (clean),
      .tile_en_i   (tile_en),
      .lane_out_i  (lane_out),
      .hist_space_i(hist_space),
      .repo_ok_i   (repo_ok),
      .ut_visits_i (ut_visits),
      .ut_lanes_i  (ut_lanes),
      .vs_start_o  (vs_start),
      .vs_tile_o   (vs_tile),
      .vs_slot_o   (vs_slot),
      .vs_count_o  (vs_count),
      .vs_pidx_o   (vs_pidx),
      .vs_paddr_o  (vs_paddr),
      .vs_retest_o (vs_retest),
      .vs_report_o (vs_report),
      .ve_valid_i  (ve_valid),
      .ve_outcome_i(ve_outcome),
      .ve_pidx_i   (ve_pidx),
      .ve_paddr_i  (ve_paddr),
      .ve_pend_i   (ve_pend),
      .ve_rt_pidx_i(ve_rt_pidx),
      .ve_rt_paddr_i(ve_rt_paddr),
      .busy_o      (sched_busy),
      .pend_o      (pend),
      .sweep_o     (sweep_busy),
      .li_valid_i  (li_valid),
      .li_addr_i   (li_addr),
      .li_ready_o  (li_ready),
      .li_rdata_o  (li_rdata),
      .pc_valid_i  (pc_valid),
      .pc_ready_o  (pc_ready)
  );

  // ==========================================================================
  // Visits
  // ==========================================================================

  wire                     he_valid;
  wire                     he_ready;
  wire [      NK_HE_W-1:0] he_entry;
  wire                     fn_valid;
  wire                     fn_ready;
  wire [ NK_TILE_ID_W-1:0] fn_tile;
  wire [NK_LHM_SLOT_W-1:0] fn_slot;

  assign ut_lane = {fn_tile, fn_slot};

  nk_lhm_seq u_seq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pat_count_i   (pat_count),
      .steps_i       (steps),
      .timeout_i     (timeout),
      .idle_i        (idle),
      .mtime_i       (mtime_i),
      .vs_start_i    (vs_start),
      .vs_tile_i     (vs_tile),
      .vs_slot_i     (vs_slot),
      .vs_count_i    (vs_count),
      .vs_pidx_i     (vs_pidx),
      .vs_paddr_i    (vs_paddr),
      .vs_retest_i   (vs_retest),
      .vs_report_i   (vs_report),
      .ve_valid_o    (ve_valid),
      .ve_outcome_o  (ve_outcome),
      .ve_pidx_o     (ve_pidx),
      .ve_paddr_o    (ve_paddr),
      .ve_pend_o     (ve_pend),
      .ve_rt_pidx_o  (ve_rt_pidx),
      .ve_rt_paddr_o (ve_rt_paddr),
      .ut_set_o      (ut_set),
      .busy_o        (seq_busy),
      .visit_o       (visit_pulse),
      .skip_o        (skip_pulse),
      .cur_step_o    (cur_step),
      .rp_re_o       (sq_re),
      .rp_addr_o     (sq_addr),
      .rp_rdata_i    (repo_rdata),
      .clk_step_req_o(clk_step_req_o),
      .clk_step_o    (clk_step_o),
      .clk_step_ack_i(clk_step_ack_i),
      .temp_req_o    (temp_req_o),
      .temp_valid_i  (temp_valid_i),
      .temp_code_i   (temp_code_i),
      .tst_valid_o   (tst_valid_o),
      .tst_cmd_o     (tst_cmd_o),
      .tst_tile_o    (tst_tile_o),
      .tst_slot_o    (tst_slot_o),
      .tst_word_o    (tst_word_o),
      .tst_data_o    (tst_data_o),
      .tst_idle_o    (tst_idle_o),
      .tst_done_i    (tst_done_i),
      .tst_result_i  (tst_result_i),
      .he_valid_o    (he_valid),
      .he_ready_i    (he_ready),
      .he_entry_o    (he_entry),
      .fn_valid_o    (fn_valid),
      .fn_ready_i    (fn_ready),
      .fn_tile_o     (fn_tile),
      .fn_slot_o     (fn_slot)
  );

  // ==========================================================================
  // Lane maps
  // ==========================================================================

  wire irq_fenced;
  wire irq_exhausted;
  wire irq_spare_bad;
  wire irq_hist;

  nk_lhm_map u_map (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lc_valid_i     (lc_valid),
      .lc_write_i     (lc_write),
      .lc_tile_i      (lc_tile),
      .lc_wdata_i     (lc_wdata),
      .lc_ready_o     (lc_ready),
      .lc_rdata_o     (lc_rdata),
      .lc_err_o       (lc_err),
      .fn_valid_i     (fn_valid),
      .fn_tile_i      (fn_tile),
      .fn_slot_i      (fn_slot),
      .fn_ready_o     (fn_ready),
      .lane_out_o     (lane_out),
      .busy_o         (map_busy),
      .irq_fenced_o   (irq_fenced),
      .irq_exhausted_o(irq_exhausted),
      .irq_spare_bad_o(irq_spare_bad),
      .map_req_o      (map_req_o),
      .map_copy_o     (map_copy_o),
      .map_from_o     (map_from_o),
      .map_to_o       (map_to_o),
      .map_o          (map_o),
      .map_ack_i      (map_ack_i)
  );

  // ==========================================================================
  // History and mesh port
  // ==========================================================================

  wire                    rq_valid;
  wire                    rq_ready;
  wire [  NK_PADDR_W-1:0] rq_addr;
  wire [ NK_NODE_X_W-1:0] rq_dstx;
  wire [ NK_NODE_Y_W-1:0] rq_dsty;
  wire [NK_LHM_TAG_W-1:0] rq_tag;
  wire [     NK_HE_W-1:0] rq_data;
  wire                    rs_valid;
  wire [NK_LHM_TAG_W-1:0] rs_tag;
  wire                    rs_ok;
  wire                    hist_idle;

  nk_lhm_hist u_hist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .he_valid_i   (he_valid),
      .he_ready_o   (he_ready),
      .he_entry_i   (he_entry),
      .space_o      (hist_space),
      .drop_o       (drop_pulse),
      .drain_en_i   (drain_en),
      .base_i       (hist_base),
      .size_i       (hist_size),
      .rdptr_i      (hist_rdptr_i),
      .hold_i       (hold_i),
      .wp_we_i      (hist_wp_we),
      .wp_data_i    (hist_wp_data),
      .err_clr_i    (hist_err_clr),
      .count_o      (hist_count),
      .outstanding_o(hist_outstanding),
      .err_o        (hist_err),
      .wrptr_o      (hist_wrptr),
      .irq_hist_o   (irq_hist),
      .idle_o       (hist_idle),
      .rq_valid_o   (rq_valid),
      .rq_ready_i   (rq_ready),
      .rq_addr_o    (rq_addr),
      .rq_dstx_o    (rq_dstx),
      .rq_dsty_o    (rq_dsty),
      .rq_tag_o     (rq_tag),
      .rq_data_o    (rq_data),
      .rs_valid_i   (rs_valid),
      .rs_tag_i     (rs_tag),
      .rs_ok_i      (rs_ok)
  );

  nk_lhm_ep u_ep (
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
      .part_i            (safety_q),
      .vc_i              (safety_vc_q),
      .rate_i            (rate_q),
      .burst_i           (burst_q),
      .rate_en_i         (rate_en_q),
      .rq_valid_i        (rq_valid),
      .rq_ready_o        (rq_ready),
      .rq_addr_i         (rq_addr),
      .rq_dstx_i         (rq_dstx),
      .rq_dsty_i         (rq_dsty),
      .rq_tag_i          (rq_tag),
      .rq_data_i         (rq_data),
      .rs_valid_o        (rs_valid),
      .rs_tag_o          (rs_tag),
      .rs_ok_o           (rs_ok)
  );

  // ==========================================================================
  // Cluster services
  // ==========================================================================

  // UNTESTED fires when UT_IRQ rises and again for every later report while
  // it stays set. A report's UT_LANES bit is in one cycle after ut_set, so
  // the report is taken from ut_set_q.
  reg ut_irq_q;
  reg ut_set_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_o    <= 1'b0;
      irq_set_o <= {NK_LHM_IRQS{1'b0}};
      ut_irq_q  <= 1'b0;
      ut_set_q  <= 1'b0;
    end else begin
      held_o                          <= hold_i && hist_idle;
      irq_set_o[NK_LHM_IRQ_FENCED]    <= irq_fenced;
      irq_set_o[NK_LHM_IRQ_EXHAUSTED] <= irq_exhausted;
      irq_set_o[NK_LHM_IRQ_HIST]      <= irq_hist;
      irq_set_o[NK_LHM_IRQ_SPARE_BAD] <= irq_spare_bad;
      irq_set_o[NK_LHM_IRQ_UNTESTED]  <= ut_irq && (!ut_irq_q || ut_set_q);
      ut_irq_q                        <= ut_irq;
      ut_set_q                        <= ut_set;
    end
  end

  assign hist_wrptr_o = {{(32 - NK_LHM_RING_W) {1'b0}}, hist_wrptr};

  wire unused_cfg = ^cfg_i[NK_CFG_SAFETY_LSB-1:NK_CFG_TILE_PART_LSB];

endmodule
