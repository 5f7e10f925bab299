// ============================================================================
// nk_lhm_sched.v : lane records, due scan and interval adaptation
// ============================================================================

module nk_lhm_sched (
    clk_i,
    rst_ni,
    test_en_i,
    pat_count_i,
    tick_i,
    ivl_min_i,
    ivl_max_i,
    dep_min_i,
    dep_max_i,
    clean_i,
    tile_en_i,
    lane_out_i,
    hist_space_i,
    repo_ok_i,
    ut_visits_i,
    ut_lanes_i,
    vs_start_o,
    vs_tile_o,
    vs_slot_o,
    vs_count_o,
    vs_pidx_o,
    vs_paddr_o,
    vs_retest_o,
    vs_report_o,
    ve_valid_i,
    ve_outcome_i,
    ve_pidx_i,
    ve_paddr_i,
    ve_pend_i,
    ve_rt_pidx_i,
    ve_rt_paddr_i,
    busy_o,
    pend_o,
    sweep_o,
    li_valid_i,
    li_addr_i,
    li_ready_o,
    li_rdata_o,
    pc_valid_i,
    pc_ready_o
);

  `include "nk_addr.vh"
  `include "nk_lhm.vh"

  localparam LANES = NK_TILES * NK_LHM_SLOTS;
  localparam [NK_LHM_LANE_W-1:0] LAST_LANE = {4'd15, 3'd4};

  // Read kinds of the single read port
  localparam [1:0] RD_NONE = 2'd0;
  localparam [1:0] RD_SCAN = 2'd1;
  localparam [1:0] RD_INFO = 2'd2;

  // Record sweeps
  localparam [1:0] SW_NONE = 2'd0;
  localparam [1:0] SW_INIT = 2'd1;
  localparam [1:0] SW_CURSOR = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire test_en_i;
  input wire [NK_LHM_PIDX_W-1:0] pat_count_i;
  input wire [15:0] tick_i;
  input wire [NK_LHM_EXP_W-1:0] ivl_min_i;
  input wire [NK_LHM_EXP_W-1:0] ivl_max_i;
  input wire [NK_LHM_DEXP_W-1:0] dep_min_i;
  input wire [NK_LHM_DEXP_W-1:0] dep_max_i;
  input wire [NK_LHM_CLEAN_W-1:0] clean_i;
  input wire [NK_TILES-1:0] tile_en_i;
  input wire [LANES-1:0] lane_out_i;
  input wire hist_space_i;
  input wire repo_ok_i;
  input wire [NK_LREC_SKIP_W-1:0] ut_visits_i;
  input wire [NK_LREC_DEPTH-1:0] ut_lanes_i;
  output reg vs_start_o;
  output reg [NK_TILE_ID_W-1:0] vs_tile_o;
  output reg [NK_LHM_SLOT_W-1:0] vs_slot_o;
  output reg [NK_LHM_PIDX_W-1:0] vs_count_o;
  output reg [NK_LHM_PIDX_W-1:0] vs_pidx_o;
  output reg [NK_LHM_PADDR_W-1:0] vs_paddr_o;
  output reg vs_retest_o;
  output reg vs_report_o;
  input wire ve_valid_i;
  input wire [1:0] ve_outcome_i;
  input wire [NK_LHM_PIDX_W-1:0] ve_pidx_i;
  input wire [NK_LHM_PADDR_W-1:0] ve_paddr_i;
  input wire ve_pend_i;
  input wire [NK_LHM_PIDX_W-1:0] ve_rt_pidx_i;
  input wire [NK_LHM_PADDR_W-1:0] ve_rt_paddr_i;
  output reg busy_o;
  output wire pend_o;
  output wire sweep_o;
  input wire li_valid_i;
  input wire [NK_LHM_LANE_W-1:0] li_addr_i;
  output reg li_ready_o;
  output reg [NK_LREC_W-1:0] li_rdata_o;
  input wire pc_valid_i;
  output reg pc_ready_o;

  function automatic [NK_LHM_LANE_W-1:0] next_lane;
    input [NK_LHM_LANE_W-1:0] lane;
    begin
      if (lane[2:0] == 3'd4) begin
        next_lane = {lane[6:3] + 4'd1, 3'd0};
      end else begin
        next_lane = {lane[6:3], lane[2:0] + 3'd1};
      end
    end
  endfunction

  function automatic [NK_LHM_EXP_W-1:0] clamp_exp;
    input [NK_LHM_EXP_W-1:0] value;
    input [NK_LHM_EXP_W-1:0] low;
    input [NK_LHM_EXP_W-1:0] high;
    reg [NK_LHM_EXP_W-1:0] raised;
    begin
      raised    = (value < low) ? low : value;
      clamp_exp = (raised > high) ? high : raised;
    end
  endfunction

  // ==========================================================================
  // Scheduler time
  // ==========================================================================

  reg [15:0] pre_q;
  reg [NK_LHM_TICK_W-1:0] now_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q <= 16'd0;
      now_q <= {NK_LHM_TICK_W{1'b0}};
    end else if (test_en_i) begin
      if (pre_q >= tick_i) begin
        pre_q <= 16'd0;
        now_q <= now_q + 1'b1;
      end else begin
        pre_q <= pre_q + 16'd1;
      end
    end
  end

  // ==========================================================================
  // Record file
  // ==========================================================================

  reg                      re;
  reg  [NK_LHM_LANE_W-1:0] raddr;
  wire [    NK_LREC_W-1:0] rdata;
  reg                      we;
  reg  [NK_LHM_LANE_W-1:0] waddr;
  reg  [    NK_LREC_W-1:0] wdata;

  nk_ram_1r1w #(
      .DEPTH(NK_LREC_DEPTH),
      .WIDTH(NK_LREC_W)
  ) u_records (
      .clk_i  (clk_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  reg [1:0] sw_mode_q;
  reg [NK_LHM_LANE_W-1:0] sw_ptr_q;
  reg sw_issue_done_q;
  reg sw_cap_q;
  reg [NK_LHM_LANE_W-1:0] sw_cap_addr_q;
  reg sw_wr_q;
  reg [NK_LHM_LANE_W-1:0] sw_wr_addr_q;
  reg [NK_LREC_W-1:0] sw_rec_q;

  reg [1:0] rd_kind_q;
  reg [1:0] ev_kind_q;
  reg [NK_LHM_LANE_W-1:0] rd_addr_q;
  reg [NK_LHM_LANE_W-1:0] ev_addr_q;
  reg [NK_LREC_W-1:0] ev_rec_q;
  reg [NK_LHM_LANE_W-1:0] scan_ptr_q;

  // ---------------------------------------------------------------- pending retest
  // A retest that was aborted is kept here. The scan then reads only that
  // lane's record and starts its retest as soon as a visit may start.
  reg pend_q;
  reg [NK_LHM_LANE_W-1:0] pend_lane_q;
  reg [NK_LHM_PIDX_W-1:0] pend_pidx_q;
  reg [NK_LHM_PADDR_W-1:0] pend_paddr_q;
  reg rd_pend_q;
  reg ev_pend_q;

  wire reading = (rd_kind_q != RD_NONE) || (ev_kind_q != RD_NONE);
  wire                     scan_ok = test_en_i && (pat_count_i != {NK_LHM_PIDX_W{1'b0}}) && repo_ok_i &&
                                     hist_space_i && !busy_o && (sw_mode_q == SW_NONE) && !pc_valid_i;
  wire info_go = li_valid_i && !li_ready_o && !reading && (sw_mode_q == SW_NONE);
  wire scan_go = scan_ok && !reading && !info_go;
  wire cursor_go = pc_valid_i && !pc_ready_o && !busy_o && !reading && (sw_mode_q == SW_NONE);

  // ---------------------------------------------------------------- evaluation
  // A record is evaluated from flip-flops: the 32-bit age and its compare
  // against 2^k fill most of the cycle.
  wire [NK_LHM_TICK_W-1:0] ev_last = ev_rec_q[NK_LREC_LAST_LSB+:NK_LHM_TICK_W];
  wire [NK_LHM_EXP_W-1:0] ev_ivl = clamp_exp(
      ev_rec_q[NK_LREC_IVL_LSB+:NK_LHM_EXP_W], ivl_min_i, ivl_max_i
  );
  wire [NK_LHM_TICK_W-1:0] ev_age = now_q - ev_last;
  wire [NK_LHM_TICK_W-1:0] ev_below = ({{(NK_LHM_TICK_W - 1) {1'b0}}, 1'b1} << ev_ivl) - 1'b1;
  wire ev_due = (ev_age & ~ev_below) != {NK_LHM_TICK_W{1'b0}};
  wire [NK_TILE_ID_W-1:0] ev_tile = ev_addr_q[6:3];
  wire ev_eligible = tile_en_i[ev_tile] && !lane_out_i[ev_tile*NK_LHM_SLOTS+ev_addr_q[2:0]];
  wire ev_scan = ev_kind_q == RD_SCAN;
  wire ev_retest = ev_scan && ev_pend_q && pend_q && ev_eligible && scan_ok;
  wire ev_start = (ev_scan && !ev_pend_q && ev_eligible && ev_due && scan_ok) || ev_retest;
  wire ev_touch = ev_scan && !ev_eligible;
  wire ev_keep = ev_scan && (ev_pend_q || (ev_eligible && ev_due && !scan_ok));
  wire ev_drop_pend = ev_scan && ev_pend_q && !ev_eligible;

  // ---------------------------------------------------------------- untested report
  wire [NK_LREC_SKIP_W-1:0] ev_skips = ev_rec_q[NK_LREC_SKIP_LSB+:NK_LREC_SKIP_W];
  wire [NK_LREC_SKIP_W:0] ev_skips_next = {1'b0, ev_skips} + 1'b1;
  wire ev_report = (ut_visits_i != {NK_LREC_SKIP_W{1'b0}}) && (ev_skips_next >= {1'b0, ut_visits_i}) &&
                   !ut_lanes_i[ev_addr_q];

  // ---------------------------------------------------------------- depth of the visit
  wire [NK_LHM_DEXP_W-1:0] ev_dep_raw = ev_rec_q[NK_LREC_DEP_LSB+:NK_LHM_DEXP_W];
  wire [NK_LHM_DEXP_W-1:0] ev_dep_low = (ev_dep_raw < dep_min_i) ? dep_min_i : ev_dep_raw;
  wire [NK_LHM_DEXP_W-1:0] ev_dep = (ev_dep_low > dep_max_i) ? dep_max_i : ev_dep_low;
  wire [NK_LHM_PIDX_W-1:0] ev_patterns = {{(NK_LHM_PIDX_W - 1) {1'b0}}, 1'b1} << ev_dep;
  wire [NK_LHM_PIDX_W-1:0] ev_count = (pat_count_i < ev_patterns) ? pat_count_i : ev_patterns;

  // ---------------------------------------------------------------- visit record
  reg [NK_LHM_LANE_W-1:0] vs_lane_q;
  reg [NK_LHM_EXP_W-1:0] vs_ivl_q;
  reg [NK_LHM_DEXP_W-1:0] vs_dep_q;
  reg [NK_LHM_CLEAN_W-1:0] vs_clean_q;
  reg [NK_LREC_SKIP_W-1:0] vs_skips_q;

  // ---------------------------------------------------------------- outcome update
  wire [NK_LHM_CLEAN_W:0] up_clean_sum = {1'b0, vs_clean_q} + 1'b1;
  wire [NK_LHM_CLEAN_W:0] up_rounds = (clean_i == {NK_LHM_CLEAN_W{1'b0}}) ? 1 : {1'b0, clean_i};
  wire up_promote = (ve_outcome_i == NK_VO_CLEAN) && (up_clean_sum >= up_rounds);
  wire up_fail = ve_outcome_i == NK_VO_FAIL;
  reg [NK_LHM_EXP_W-1:0] up_ivl;
  reg [NK_LHM_DEXP_W-1:0] up_dep;
  reg [NK_LHM_CLEAN_W-1:0] up_clean;
  reg [NK_LREC_SKIP_W-1:0] up_skips;

  always @(*) begin
    up_ivl   = vs_ivl_q;
    up_dep   = vs_dep_q;
    up_clean = vs_clean_q;
    up_skips = vs_skips_q;
    if (ve_outcome_i == NK_VO_SKIP) begin
      up_skips = (vs_skips_q == {NK_LREC_SKIP_W{1'b1}}) ? vs_skips_q : vs_skips_q + 1'b1;
    end else if (ve_outcome_i != NK_VO_RETEST) begin
      up_skips = {NK_LREC_SKIP_W{1'b0}};
    end
    if (up_fail) begin
      up_ivl   = clamp_exp((vs_ivl_q == 0) ? vs_ivl_q : vs_ivl_q - 1'b1, ivl_min_i, ivl_max_i);
      up_dep   = (vs_dep_q < dep_max_i) ? vs_dep_q + 1'b1 : dep_max_i;
      up_clean = {NK_LHM_CLEAN_W{1'b0}};
    end else if (up_promote) begin
      up_ivl = clamp_exp((vs_ivl_q == {NK_LHM_EXP_W{1'b1}}) ? vs_ivl_q : vs_ivl_q + 1'b1, ivl_min_i,
                         ivl_max_i);
      up_dep = (vs_dep_q > dep_min_i) ? vs_dep_q - 1'b1 : dep_min_i;
      up_clean = {NK_LHM_CLEAN_W{1'b0}};
    end else if (ve_outcome_i == NK_VO_CLEAN) begin
      up_clean = up_clean_sum[NK_LHM_CLEAN_W-1:0];
    end
  end

  function automatic [NK_LREC_W-1:0] record;
    input [NK_LHM_TICK_W-1:0] last;
    input [NK_LHM_EXP_W-1:0] ivl;
    input [NK_LHM_DEXP_W-1:0] dep;
    input [NK_LHM_CLEAN_W-1:0] clean;
    input [NK_LHM_PIDX_W-1:0] pidx;
    input [NK_LHM_PADDR_W-1:0] paddr;
    input [NK_LREC_SKIP_W-1:0] skips;
    begin
      record                                    = {NK_LREC_W{1'b0}};
      record[NK_LREC_LAST_LSB+:NK_LHM_TICK_W]   = last;
      record[NK_LREC_IVL_LSB+:NK_LHM_EXP_W]     = ivl;
      record[NK_LREC_DEP_LSB+:NK_LHM_DEXP_W]    = dep;
      record[NK_LREC_CLEAN_LSB+:NK_LHM_CLEAN_W] = clean;
      record[NK_LREC_PIDX_LSB+:NK_LHM_PIDX_W]   = pidx;
      record[NK_LREC_PADDR_LSB+:NK_LHM_PADDR_W] = paddr;
      record[NK_LREC_SKIP_LSB+:NK_LREC_SKIP_W]  = skips;
    end
  endfunction

  // ---------------------------------------------------------------- port selection
  always @(*) begin
    re    = 1'b0;
    raddr = pend_q ? pend_lane_q : scan_ptr_q;
    if (sw_mode_q == SW_CURSOR && !sw_issue_done_q) begin
      re    = 1'b1;
      raddr = sw_ptr_q;
    end else if (info_go) begin
      re    = 1'b1;
      raddr = li_addr_i;
    end else if (scan_go) begin
      re = 1'b1;
    end
  end

  always @(*) begin
    we    = 1'b0;
    waddr = vs_lane_q;
    wdata = record(now_q, up_ivl, up_dep, up_clean, ve_pidx_i, ve_paddr_i, up_skips);
    if (sw_mode_q == SW_INIT) begin
      we = 1'b1;
      waddr = sw_ptr_q;
      wdata = record(
        {NK_LHM_TICK_W{1'b0}},
        NK_LR_RST_IVL_MAX,
        {NK_LHM_DEXP_W{1'b0}},
        {NK_LHM_CLEAN_W{1'b0}},
        {NK_LHM_PIDX_W{1'b0}},
        {NK_LHM_PADDR_W{1'b0}},
        {NK_LREC_SKIP_W{1'b0}}
      );
    end else if (sw_wr_q) begin
      we    = 1'b1;
      waddr = sw_wr_addr_q;
      wdata = sw_rec_q;
    end else if (ve_valid_i) begin
      we = 1'b1;
    end else if (ev_touch) begin
      we    = 1'b1;
      waddr = ev_addr_q;
      wdata = ev_rec_q;
      wdata[NK_LREC_LAST_LSB+:NK_LHM_TICK_W] = now_q;
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_mode_q       <= SW_INIT;
      sw_ptr_q        <= {NK_LHM_LANE_W{1'b0}};
      sw_issue_done_q <= 1'b0;
      sw_cap_q        <= 1'b0;
      sw_wr_q         <= 1'b0;
      rd_kind_q       <= RD_NONE;
      ev_kind_q       <= RD_NONE;
      scan_ptr_q      <= {NK_LHM_LANE_W{1'b0}};
      busy_o          <= 1'b0;
      vs_start_o      <= 1'b0;
      li_ready_o      <= 1'b0;
      pc_ready_o      <= 1'b0;
      pend_q          <= 1'b0;
    end else begin
      vs_start_o <= ev_start;
      li_ready_o <= ev_kind_q == RD_INFO;
      pc_ready_o <= 1'b0;

      // Read pipeline
      rd_kind_q  <= info_go ? RD_INFO : (scan_go ? RD_SCAN : RD_NONE);
      ev_kind_q  <= rd_kind_q;
      // Pending retest: set by an aborted retest, cleared by any other visit
      // end, by a new pattern count and when the lane leaves the schedule
      if (ve_valid_i) begin
        pend_q <= ve_pend_i;
      end else if (ev_drop_pend || (sw_mode_q == SW_CURSOR)) begin
        pend_q <= 1'b0;
      end

      if (ev_scan && !ev_keep) begin
        scan_ptr_q <= (ev_addr_q == LAST_LANE) ? {NK_LHM_LANE_W{1'b0}} : next_lane(ev_addr_q);
      end

      // Visit in progress, from its start to its record write
      if (ev_start) begin
        busy_o <= 1'b1;
      end else if (ve_valid_i) begin
        busy_o <= 1'b0;
      end

      // Sweeps over all 80 records
      case (sw_mode_q)
        SW_INIT: begin
          sw_ptr_q <= next_lane(sw_ptr_q);
          if (sw_ptr_q == LAST_LANE) begin
            sw_mode_q <= SW_NONE;
            sw_ptr_q  <= {NK_LHM_LANE_W{1'b0}};
          end
        end
        SW_CURSOR: begin
          if (!sw_issue_done_q) begin
            sw_ptr_q <= next_lane(sw_ptr_q);
            if (sw_ptr_q == LAST_LANE) begin
              sw_issue_done_q <= 1'b1;
            end
          end
          if (sw_wr_q && (sw_wr_addr_q == LAST_LANE)) begin
            sw_mode_q       <= SW_NONE;
            sw_ptr_q        <= {NK_LHM_LANE_W{1'b0}};
            sw_issue_done_q <= 1'b0;
            pc_ready_o      <= 1'b1;
          end
        end
        default: begin
          if (cursor_go) begin
            sw_mode_q <= SW_CURSOR;
          end
        end
      endcase
      sw_cap_q <= (sw_mode_q == SW_CURSOR) && !sw_issue_done_q;
      sw_wr_q  <= sw_cap_q;
    end
  end

  always @(posedge clk_i) begin
    rd_addr_q <= raddr;
    ev_addr_q <= rd_addr_q;
    rd_pend_q <= pend_q && (raddr == pend_lane_q);
    ev_pend_q <= rd_pend_q;
    if (ve_valid_i) begin
      pend_lane_q  <= vs_lane_q;
      pend_pidx_q  <= ve_rt_pidx_i;
      pend_paddr_q <= ve_rt_paddr_i;
    end
    if (rd_kind_q != RD_NONE) begin
      ev_rec_q <= rdata;
    end
    if (ev_kind_q == RD_INFO) begin
      li_rdata_o <= ev_rec_q;
    end

    // Cursor sweep: capture, then write with the cursor cleared
    sw_cap_addr_q <= sw_ptr_q;
    sw_wr_addr_q  <= sw_cap_addr_q;
    if (sw_cap_q) begin
      sw_rec_q                                    <= rdata;
      sw_rec_q[NK_LREC_PIDX_LSB+:NK_LHM_PIDX_W]   <= {NK_LHM_PIDX_W{1'b0}};
      sw_rec_q[NK_LREC_PADDR_LSB+:NK_LHM_PADDR_W] <= {NK_LHM_PADDR_W{1'b0}};
    end

    // Visit record, kept for the update at its end
    if (ev_start) begin
      vs_lane_q  <= ev_addr_q;
      vs_ivl_q   <= ev_ivl;
      vs_dep_q   <= ev_dep;
      vs_clean_q  <= ev_rec_q[NK_LREC_CLEAN_LSB+:NK_LHM_CLEAN_W];
      vs_skips_q  <= ev_skips;
      vs_tile_o   <= ev_tile;
      vs_slot_o   <= ev_addr_q[2:0];
      vs_count_o  <= ev_retest ? {{(NK_LHM_PIDX_W - 1) {1'b0}}, 1'b1} : ev_count;
      vs_pidx_o   <= ev_retest ? pend_pidx_q : ev_rec_q[NK_LREC_PIDX_LSB+:NK_LHM_PIDX_W];
      vs_paddr_o  <= ev_retest ? pend_paddr_q : ev_rec_q[NK_LREC_PADDR_LSB+:NK_LHM_PADDR_W];
      vs_retest_o <= ev_retest;
      vs_report_o <= ev_report && !ev_retest;
    end
  end

  assign sweep_o = sw_mode_q != SW_NONE;
  assign pend_o  = pend_q;

endmodule
