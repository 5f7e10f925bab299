// ============================================================================
// nk_lhm_regs.v : lane health monitor configuration registers
// ============================================================================

module nk_lhm_regs (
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
    test_en_o,
    pat_count_o,
    tick_o,
    ivl_min_o,
    ivl_max_o,
    dep_min_o,
    dep_max_o,
    clean_o,
    idle_o,
    timeout_o,
    steps_o,
    tile_en_o,
    drain_en_o,
    hist_base_o,
    hist_size_o,
    visit_i,
    skip_i,
    drop_i,
    visit_busy_i,
    map_busy_i,
    sweep_busy_i,
    cur_step_i,
    hist_count_i,
    hist_outstanding_i,
    hist_err_i,
    hist_wrptr_i,
    hist_rdptr_i,
    hist_err_clr_o,
    hist_wp_we_o,
    hist_wp_data_o,
    rp_valid_o,
    rp_write_o,
    rp_addr_o,
    rp_wdata_o,
    rp_ready_i,
    rp_rdata_i,
    lc_valid_o,
    lc_write_o,
    lc_tile_o,
    lc_wdata_o,
    lc_ready_i,
    lc_rdata_i,
    lc_err_i,
    li_valid_o,
    li_addr_o,
    li_ready_i,
    li_rdata_i,
    pc_valid_o,
    pc_ready_i,
    ck_start_o,
    repo_status_i,
    ut_visits_o,
    ut_lanes_o,
    ut_set_i,
    ut_lane_i,
    pend_i,
    ut_irq_o
);

  `include "nk_addr.vh"
  `include "nk_cfg.vh"
  `include "nk_lhm.vh"

  localparam STEPS_W = 18;
  localparam BASE_W = NK_PADDR_W - 4;

  // Sub-access targets
  localparam [2:0] SUB_NONE = 3'd0;
  localparam [2:0] SUB_REPO = 3'd1;
  localparam [2:0] SUB_LANE = 3'd2;
  localparam [2:0] SUB_INFO = 3'd3;
  localparam [2:0] SUB_COUNT = 3'd4;

  input wire clk_i;
  input wire rst_ni;
  input wire reg_valid_i;
  input wire reg_write_i;
  input wire [NK_CSR_ADDR_W-1:0] reg_addr_i;
  input wire [31:0] reg_wdata_i;
  input wire [3:0] reg_wstrb_i;
  output reg reg_ready_o;
  output reg [31:0] reg_rdata_o;
  output reg reg_err_o;
  output reg test_en_o;
  output reg [NK_LHM_PIDX_W-1:0] pat_count_o;
  output reg [15:0] tick_o;
  output reg [NK_LHM_EXP_W-1:0] ivl_min_o;
  output reg [NK_LHM_EXP_W-1:0] ivl_max_o;
  output reg [NK_LHM_DEXP_W-1:0] dep_min_o;
  output reg [NK_LHM_DEXP_W-1:0] dep_max_o;
  output reg [NK_LHM_CLEAN_W-1:0] clean_o;
  output reg [7:0] idle_o;
  output reg [15:0] timeout_o;
  output reg [STEPS_W-1:0] steps_o;
  output reg [NK_TILES-1:0] tile_en_o;
  output reg drain_en_o;
  output reg [BASE_W-1:0] hist_base_o;
  output reg [NK_LHM_RING_W-1:0] hist_size_o;
  input wire visit_i;
  input wire skip_i;
  input wire drop_i;
  input wire visit_busy_i;
  input wire map_busy_i;
  input wire sweep_busy_i;
  input wire [NK_LHM_STEP_W-1:0] cur_step_i;
  input wire [NK_LHM_HIST_CNT_W-1:0] hist_count_i;
  input wire [2:0] hist_outstanding_i;
  input wire hist_err_i;
  input wire [NK_LHM_RING_W-1:0] hist_wrptr_i;
  input wire [31:0] hist_rdptr_i;
  output wire hist_err_clr_o;
  output wire hist_wp_we_o;
  output wire [NK_LHM_RING_W-1:0] hist_wp_data_o;
  output wire rp_valid_o;
  output wire rp_write_o;
  output wire [NK_LHM_PADDR_W-1:0] rp_addr_o;
  output wire [63:0] rp_wdata_o;
  input wire rp_ready_i;
  input wire [63:0] rp_rdata_i;
  output wire lc_valid_o;
  output wire lc_write_o;
  output wire [NK_TILE_ID_W-1:0] lc_tile_o;
  output wire [31:0] lc_wdata_o;
  input wire lc_ready_i;
  input wire [31:0] lc_rdata_i;
  input wire lc_err_i;
  output wire li_valid_o;
  output wire [NK_LHM_LANE_W-1:0] li_addr_o;
  input wire li_ready_i;
  input wire [NK_LREC_W-1:0] li_rdata_i;
  output wire pc_valid_o;
  input wire pc_ready_i;
  output reg ck_start_o;
  input wire [31:0] repo_status_i;
  output reg [NK_LREC_SKIP_W-1:0] ut_visits_o;
  output reg [NK_LREC_DEPTH-1:0] ut_lanes_o;
  input wire ut_set_i;
  input wire [NK_LHM_LANE_W-1:0] ut_lane_i;
  input wire pend_i;
  output wire ut_irq_o;

  // ==========================================================================
  // Decode
  // ==========================================================================

  wire [31:0] wmask = {
    {8{reg_wstrb_i[3]}}, {8{reg_wstrb_i[2]}}, {8{reg_wstrb_i[1]}}, {8{reg_wstrb_i[0]}}
  };
  wire in_ctrl = reg_addr_i[15:8] == NK_LR_CTRL[15:8];
  wire in_lane = in_ctrl && (reg_addr_i[7:6] == NK_LR_LANE_CFG[7:6]);
  wire in_ut_lanes = in_ctrl && (reg_addr_i[7:4] == NK_LR_UT_LANES[7:4]);
  wire in_repo = reg_addr_i[15:12] == NK_LR_REPO[15:12];
  wire in_info = reg_addr_i[15:9] == NK_LR_LANE_INFO[15:9];
  wire [7:0] reg_off = {reg_addr_i[7:2], 2'b00};
  wire info_slot_ok = reg_addr_i[4:2] < NK_LHM_SLOTS[2:0];
  wire        repo_refused = reg_write_i && ((pat_count_o != {NK_LHM_PIDX_W{1'b0}}) || (reg_wstrb_i != 4'hf));
  wire unused_addr = ^reg_addr_i[1:0];
  wire unused_info = ^{li_rdata_i[NK_LREC_SKIP_LSB-1:NK_LREC_PADDR_LSB], li_rdata_i[NK_LREC_IVL_LSB-1:0]};

  // Slots 5 to 7 of each tile's byte of UT_LANES do not exist
  localparam [NK_LREC_DEPTH-1:0] UT_SLOTS = {(NK_LREC_DEPTH / 8) {8'h1f}};

  function automatic [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [31:0] mask;
    begin
      merge = (old_value & ~mask) | (new_value & mask);
    end
  endfunction

  // ---------------------------------------------------------------- current values
  reg [31:0] skips_q;
  reg [31:0] visits_q;
  reg [31:0] drop_q;
  reg [31:0] repo_lo_q;
  reg        ut_ie_q;
  reg [31:0] cur;
  reg        known;

  always @(*) begin
    known = 1'b1;
    cur   = 32'd0;
    case (reg_off)
      NK_LR_CTRL[7:0]: cur[1:0] = {ut_ie_q, test_en_o};
      NK_LR_STATUS[7:0]: cur = {20'd0, cur_step_i, 3'd0, pend_i, ut_irq_o, sweep_busy_i, map_busy_i, visit_busy_i};
      NK_LR_PAT_COUNT[7:0]: cur[NK_LHM_PIDX_W-1:0] = pat_count_o;
      NK_LR_TICK[7:0]: cur[15:0] = tick_o;
      NK_LR_INTERVAL[7:0]: cur = {19'd0, ivl_max_o, 3'd0, ivl_min_o};
      NK_LR_DEPTH[7:0]: cur = {21'd0, dep_max_o, 5'd0, dep_min_o};
      NK_LR_CLEAN[7:0]: cur[NK_LHM_CLEAN_W-1:0] = clean_o;
      NK_LR_IDLE[7:0]: cur[7:0] = idle_o;
      NK_LR_TIMEOUT[7:0]: cur[15:0] = timeout_o;
      NK_LR_STEPS[7:0]: cur[STEPS_W-1:0] = steps_o;
      NK_LR_TILE_EN[7:0]: cur[NK_TILES-1:0] = tile_en_o;
      NK_LR_VISITS[7:0]: cur = visits_q;
      NK_LR_SKIPS[7:0]: cur = skips_q;
      NK_LR_UNTESTED[7:0]: cur[NK_LREC_SKIP_W-1:0] = ut_visits_o;
      NK_LR_REPO_STATUS[7:0]: cur = repo_status_i;
      NK_LR_UT_LANES[7:0]: cur = ut_lanes_o[31:0];
      NK_LR_UT_LANES[7:0] + 8'd4: cur = ut_lanes_o[63:32];
      NK_LR_UT_LANES[7:0] + 8'd8: cur = ut_lanes_o[95:64];
      NK_LR_UT_LANES[7:0] + 8'd12: cur = ut_lanes_o[127:96];
      NK_LR_HIST_CTRL[7:0]: cur[0] = drain_en_o;
      NK_LR_HIST_STATUS[7:0]:
      cur = {15'd0, hist_err_i, 1'b0, hist_outstanding_i, 3'd0, hist_count_i};
      NK_LR_HIST_BASE_LO[7:0]: cur = {hist_base_o[27:0], 4'd0};
      NK_LR_HIST_BASE_HI[7:0]: cur[7:0] = hist_base_o[BASE_W-1:28];
      NK_LR_HIST_SIZE[7:0]: cur[NK_LHM_RING_W-1:0] = hist_size_o;
      NK_LR_HIST_WRPTR[7:0]: cur[NK_LHM_RING_W-1:0] = hist_wrptr_i;
      NK_LR_HIST_RDPTR[7:0]: cur = hist_rdptr_i;
      NK_LR_HIST_DROP[7:0]: cur = drop_q;
      default: known = 1'b0;
    endcase
  end

  wire [31:0] merged = merge(cur, reg_wdata_i, wmask);

  // ==========================================================================
  // Access sequencing
  // ==========================================================================

  reg  [ 2:0] sub_q;
  wire        idle_bus = (sub_q == SUB_NONE) && !reg_ready_o;
  wire        take = reg_valid_i && idle_bus;
  wire        take_ctrl = take && in_ctrl && !in_lane;
  wire        wr_ctrl = take_ctrl && reg_write_i && known;
  reg  [ 2:0] sub_next;
  reg         sub_done;
  reg  [31:0] sub_rdata;
  reg         sub_err;

  always @(*) begin
    sub_next = SUB_NONE;
    if (in_lane) begin
      sub_next = SUB_LANE;
    end else if (in_repo && !repo_refused && (reg_addr_i[2] || !reg_write_i)) begin
      sub_next = SUB_REPO;
    end else if (in_info && info_slot_ok && !reg_write_i) begin
      sub_next = SUB_INFO;
    end else if (in_ctrl && (reg_off == NK_LR_PAT_COUNT[7:0]) && reg_write_i) begin
      sub_next = SUB_COUNT;
    end
  end

  always @(*) begin
    sub_done  = 1'b0;
    sub_rdata = 32'd0;
    sub_err   = 1'b0;
    case (sub_q)
      SUB_REPO: begin
        sub_done  = rp_ready_i;
        sub_rdata = reg_addr_i[2] ? rp_rdata_i[63:32] : rp_rdata_i[31:0];
      end
      SUB_LANE: begin
        sub_done  = lc_ready_i;
        sub_rdata = lc_rdata_i;
        sub_err   = lc_err_i;
      end
      SUB_INFO: begin
        sub_done = li_ready_i;
        sub_rdata = {
          5'd0,
          li_rdata_i[NK_LREC_SKIP_LSB+:NK_LREC_SKIP_W],
          li_rdata_i[NK_LREC_PIDX_LSB+:NK_LHM_PIDX_W],
          li_rdata_i[NK_LREC_CLEAN_LSB+:NK_LHM_CLEAN_W],
          1'b0,
          li_rdata_i[NK_LREC_DEP_LSB+:NK_LHM_DEXP_W],
          3'd0,
          li_rdata_i[NK_LREC_IVL_LSB+:NK_LHM_EXP_W]
        };
      end
      SUB_COUNT: sub_done = pc_ready_i;
      default: begin
      end
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_q       <= SUB_NONE;
      reg_ready_o <= 1'b0;
      reg_rdata_o <= 32'd0;
      reg_err_o   <= 1'b0;
    end else begin
      reg_ready_o <= 1'b0;
      if (take) begin
        if (sub_next != SUB_NONE) begin
          sub_q <= sub_next;
        end else begin
          // Direct registers, refused repository writes and holes
          reg_ready_o <= 1'b1;
          reg_rdata_o <= (take_ctrl && !reg_write_i) ? cur : 32'd0;
          reg_err_o <= in_repo ? repo_refused : (in_info ? !info_slot_ok : (!take_ctrl || !known));
        end
      end else if (sub_done) begin
        sub_q       <= SUB_NONE;
        reg_ready_o <= 1'b1;
        reg_rdata_o <= reg_write_i ? 32'd0 : sub_rdata;
        reg_err_o   <= sub_err;
      end
    end
  end

  // ---------------------------------------------------------------- sub-access requests
  assign rp_valid_o = sub_q == SUB_REPO;
  assign rp_write_o = reg_write_i;
  assign rp_addr_o = reg_addr_i[11:3];
  assign rp_wdata_o = {reg_wdata_i, repo_lo_q};
  assign lc_valid_o = sub_q == SUB_LANE;
  assign lc_write_o = reg_write_i;
  assign lc_tile_o = reg_addr_i[5:2];
  assign lc_wdata_o = merge(lc_rdata_i, reg_wdata_i, wmask);
  assign li_valid_o = sub_q == SUB_INFO;
  assign li_addr_o = {reg_addr_i[8:5], reg_addr_i[4:2]};
  assign pc_valid_o = sub_q == SUB_COUNT;
  assign ut_irq_o = ut_ie_q && (ut_lanes_o != {NK_LREC_DEPTH{1'b0}});

  // ---------------------------------------------------------------- untested lanes
  // A report sets the lane's bit and a one written by software clears it.
  // A report in the cycle of the clear wins, so no report is lost.
  wire                     ut_write = wr_ctrl && in_ut_lanes;
  reg  [NK_LREC_DEPTH-1:0] ut_clear;
  reg  [NK_LREC_DEPTH-1:0] ut_set;

  always @(*) begin
    ut_clear = {NK_LREC_DEPTH{1'b0}};
    if (ut_write) begin
      ut_clear[reg_addr_i[3:2]*32+:32] = reg_wdata_i & wmask;
    end
    ut_set = {NK_LREC_DEPTH{1'b0}};
    ut_set[ut_lane_i] = ut_set_i;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ut_lanes_o <= {NK_LREC_DEPTH{1'b0}};
    end else begin
      ut_lanes_o <= ((ut_lanes_o & ~ut_clear) | ut_set) & UT_SLOTS;
    end
  end

  assign hist_err_clr_o = wr_ctrl && (reg_off == NK_LR_HIST_STATUS[7:0]) && reg_wstrb_i[2] &&
                          reg_wdata_i[16];
  assign hist_wp_we_o = wr_ctrl && (reg_off == NK_LR_HIST_WRPTR[7:0]);
  assign hist_wp_data_o = merged[NK_LHM_RING_W-1:0];

  // ==========================================================================
  // Register state
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_en_o   <= 1'b0;
      pat_count_o <= {NK_LHM_PIDX_W{1'b0}};
      tick_o      <= NK_LR_RST_TICK;
      ivl_min_o   <= NK_LR_RST_IVL_MIN;
      ivl_max_o   <= NK_LR_RST_IVL_MAX;
      dep_min_o   <= NK_LR_RST_DEP_MIN;
      dep_max_o   <= NK_LR_RST_DEP_MAX;
      clean_o     <= NK_LR_RST_CLEAN;
      idle_o      <= NK_LR_RST_IDLE;
      timeout_o   <= NK_LR_RST_TIMEOUT;
      steps_o     <= {STEPS_W{1'b0}};
      tile_en_o   <= {NK_TILES{1'b1}};
      drain_en_o  <= 1'b0;
      hist_base_o <= {BASE_W{1'b0}};
      hist_size_o <= {NK_LHM_RING_W{1'b0}};
      visits_q    <= 32'd0;
      skips_q     <= 32'd0;
      drop_q      <= 32'd0;
      repo_lo_q   <= 32'd0;
      ut_ie_q     <= 1'b0;
      ut_visits_o <= NK_LR_RST_UT_VISITS;
      ck_start_o  <= 1'b0;
    end else begin
      ck_start_o <= (sub_q == SUB_COUNT) && pc_ready_i;

      // Counters
      if (visit_i) begin
        visits_q <= visits_q + 32'd1;
      end
      if (wr_ctrl && (reg_off == NK_LR_SKIPS[7:0])) begin
        skips_q <= 32'd0;
      end else if (skip_i && (skips_q != 32'hffff_ffff)) begin
        skips_q <= skips_q + 32'd1;
      end
      if (wr_ctrl && (reg_off == NK_LR_HIST_DROP[7:0])) begin
        drop_q <= 32'd0;
      end else if (drop_i && (drop_q != 32'hffff_ffff)) begin
        drop_q <= drop_q + 32'd1;
      end

      // Pattern count, taken once the cursor reset is done
      if ((sub_q == SUB_COUNT) && pc_ready_i) begin
        pat_count_o <= merged[NK_LHM_PIDX_W-1:0];
      end

      // Repository staging
      if (take && in_repo && reg_write_i && !repo_refused && !reg_addr_i[2]) begin
        repo_lo_q <= reg_wdata_i;
      end

      // Read-write fields
      if (wr_ctrl) begin
        case (reg_off)
          NK_LR_CTRL[7:0]: begin
            test_en_o <= merged[NK_LCTRL_TEST_EN];
            ut_ie_q   <= merged[NK_LCTRL_UT_IE];
          end
          NK_LR_UNTESTED[7:0]: ut_visits_o <= merged[NK_LREC_SKIP_W-1:0];
          NK_LR_TICK[7:0]: tick_o <= merged[15:0];
          NK_LR_INTERVAL[7:0]: begin
            ivl_min_o <= merged[4:0];
            ivl_max_o <= merged[12:8];
          end
          NK_LR_DEPTH[7:0]: begin
            dep_min_o <= merged[2:0];
            dep_max_o <= merged[10:8];
          end
          NK_LR_CLEAN[7:0]: clean_o <= merged[NK_LHM_CLEAN_W-1:0];
          NK_LR_IDLE[7:0]: idle_o <= merged[7:0];
          NK_LR_TIMEOUT[7:0]: timeout_o <= merged[15:0];
          NK_LR_STEPS[7:0]: steps_o <= merged[STEPS_W-1:0];
          NK_LR_TILE_EN[7:0]: tile_en_o <= merged[NK_TILES-1:0];
          NK_LR_HIST_CTRL[7:0]: drain_en_o <= merged[0];
          NK_LR_HIST_BASE_LO[7:0]: hist_base_o[27:0] <= merged[31:4];
          NK_LR_HIST_BASE_HI[7:0]: hist_base_o[BASE_W-1:28] <= merged[7:0];
          NK_LR_HIST_SIZE[7:0]: hist_size_o <= merged[NK_LHM_RING_W-1:0];
          default: begin
          end
        endcase
      end
    end
  end

endmodule
