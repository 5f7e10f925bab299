// ============================================================================
// nk_lhm_seq.v : visit sequencer, clock step, temperature and test bus
// ============================================================================

module nk_lhm_seq (
    clk_i,
    rst_ni,
    pat_count_i,
    steps_i,
    timeout_i,
    idle_i,
    mtime_i,
    vs_start_i,
    vs_tile_i,
    vs_slot_i,
    vs_count_i,
    vs_pidx_i,
    vs_paddr_i,
    vs_retest_i,
    vs_report_i,
    ve_valid_o,
    ve_outcome_o,
    ve_pidx_o,
    ve_paddr_o,
    ve_pend_o,
    ve_rt_pidx_o,
    ve_rt_paddr_o,
    ut_set_o,
    busy_o,
    visit_o,
    skip_o,
    cur_step_o,
    rp_re_o,
    rp_addr_o,
    rp_rdata_i,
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
    he_valid_o,
    he_ready_i,
    he_entry_o,
    fn_valid_o,
    fn_ready_i,
    fn_tile_o,
    fn_slot_o
);

  `include "nk_addr.vh"
  `include "nk_lhm.vh"

  localparam STEPS_W = 18;
  localparam TIME_W = 64;
  localparam OPS = 7;

  // Visit states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_PREP = 4'd1;
  localparam [3:0] ST_READ = 4'd2;
  localparam [3:0] ST_NEXT = 4'd3;
  localparam [3:0] ST_ARM = 4'd4;
  localparam [3:0] ST_WAIT = 4'd5;
  localparam [3:0] ST_LOG = 4'd6;
  localparam [3:0] ST_FENCE = 4'd7;
  localparam [3:0] ST_RETURN = 4'd8;
  localparam [3:0] ST_REPORT = 4'd9;
  localparam [3:0] ST_SEED = 4'd10;

  // Clock step handshake
  localparam [1:0] CK_IDLE = 2'd0;
  localparam [1:0] CK_REQ = 2'd1;
  localparam [1:0] CK_DROP = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_LHM_PIDX_W-1:0] pat_count_i;
  input wire [STEPS_W-1:0] steps_i;
  input wire [15:0] timeout_i;
  input wire [7:0] idle_i;
  input wire [TIME_W-1:0] mtime_i;
  input wire vs_start_i;
  input wire [NK_TILE_ID_W-1:0] vs_tile_i;
  input wire [NK_LHM_SLOT_W-1:0] vs_slot_i;
  input wire [NK_LHM_PIDX_W-1:0] vs_count_i;
  input wire [NK_LHM_PIDX_W-1:0] vs_pidx_i;
  input wire [NK_LHM_PADDR_W-1:0] vs_paddr_i;
  input wire vs_retest_i;
  input wire vs_report_i;
  output reg ve_valid_o;
  output reg [1:0] ve_outcome_o;
  output reg [NK_LHM_PIDX_W-1:0] ve_pidx_o;
  output reg [NK_LHM_PADDR_W-1:0] ve_paddr_o;
  output reg ve_pend_o;
  output reg [NK_LHM_PIDX_W-1:0] ve_rt_pidx_o;
  output reg [NK_LHM_PADDR_W-1:0] ve_rt_paddr_o;
  output reg ut_set_o;
  output wire busy_o;
  output wire visit_o;
  output wire skip_o;
  output wire [NK_LHM_STEP_W-1:0] cur_step_o;
  output wire rp_re_o;
  output wire [NK_LHM_PADDR_W-1:0] rp_addr_o;
  input wire [63:0] rp_rdata_i;
  output reg clk_step_req_o;
  output reg [NK_LHM_STEP_W-1:0] clk_step_o;
  input wire clk_step_ack_i;
  output reg temp_req_o;
  input wire temp_valid_i;
  input wire [NK_LHM_TEMP_W-1:0] temp_code_i;
  output reg tst_valid_o;
  output reg [NK_TST_CMD_W-1:0] tst_cmd_o;
  output reg [NK_TILE_ID_W-1:0] tst_tile_o;
  output reg [NK_LHM_SLOT_W-1:0] tst_slot_o;
  output reg [NK_TST_WCODE_W-1:0] tst_word_o;
  output reg [63:0] tst_data_o;
  output reg [7:0] tst_idle_o;
  input wire [NK_TILES-1:0] tst_done_i;
  input wire [NK_TILES*NK_TST_RES_W-1:0] tst_result_i;
  output reg he_valid_o;
  input wire he_ready_i;
  output reg [NK_HE_W-1:0] he_entry_o;
  output reg fn_valid_o;
  input wire fn_ready_i;
  output wire [NK_TILE_ID_W-1:0] fn_tile_o;
  output wire [NK_LHM_SLOT_W-1:0] fn_slot_o;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  reg                             ack_q;
  reg                             temp_valid_q;
  reg [        NK_LHM_TEMP_W-1:0] temp_code_q;
  reg [             NK_TILES-1:0] done_q;
  reg [NK_TILES*NK_TST_RES_W-1:0] result_q;
  reg [               TIME_W-1:0] mtime_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q        <= 1'b0;
      temp_valid_q <= 1'b0;
      done_q       <= {NK_TILES{1'b0}};
    end else begin
      ack_q        <= clk_step_ack_i;
      temp_valid_q <= temp_valid_i;
      done_q       <= tst_done_i;
    end
  end

  always @(posedge clk_i) begin
    temp_code_q <= temp_code_i;
    result_q    <= tst_result_i;
    mtime_q     <= mtime_i;
  end

  // ==========================================================================
  // Visit state
  // ==========================================================================

  reg  [               3:0] st_q;
  reg  [  NK_TILE_ID_W-1:0] tile_q;
  reg  [ NK_LHM_SLOT_W-1:0] slot_q;
  reg  [ NK_LHM_PIDX_W-1:0] left_q;
  reg  [ NK_LHM_PIDX_W-1:0] pidx_q;
  reg  [NK_LHM_PADDR_W-1:0] paddr_q;
  reg  [ NK_LHM_STEP_W-1:0] test_step_q;
  reg  [ NK_LHM_TEMP_W-1:0] temp_q;
  reg                       temp_have_q;
  reg                       retest_q;
  reg                       fail_seen_q;
  reg                       skipped_q;
  reg                       pend_q;
  reg                       report_q;
  reg                       retest_visit_q;
  reg                       log_untested_q;
  reg  [               1:0] step_idx_q;

  // ---------------------------------------------------------------- step list
  wire [               1:0] steps_last = steps_i[17:16];
  wire [               1:0] step_sel = (step_idx_q > steps_last) ? 2'd0 : step_idx_q;
  wire [ NK_LHM_STEP_W-1:0] step_pick = steps_i[step_sel*NK_LHM_STEP_W+:NK_LHM_STEP_W];

  // ---------------------------------------------------------------- clock step handshake
  // cur_q is the step that clk_test_i was last acknowledged at. No step is
  // requested while a test is armed or between the patterns of a visit.
  reg  [               1:0] ck_q;
  reg  [ NK_LHM_STEP_W-1:0] cur_q;
  reg  [ NK_LHM_STEP_W-1:0] want;
  reg                       want_valid;
  wire                      ck_idle = (ck_q == CK_IDLE) && !ack_q;
  wire                      ck_at_want = ck_idle && (cur_q == want);

  always @(*) begin
    want_valid = 1'b0;
    want       = {NK_LHM_STEP_W{1'b0}};
    case (st_q)
      ST_PREP, ST_READ, ST_ARM: begin
        want_valid = 1'b1;
        want       = retest_q ? {NK_LHM_STEP_W{1'b0}} : test_step_q;
      end
      ST_FENCE, ST_RETURN: want_valid = 1'b1;
      default: begin
      end
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ck_q           <= CK_IDLE;
      cur_q          <= {NK_LHM_STEP_W{1'b0}};
      clk_step_req_o <= 1'b0;
      clk_step_o     <= {NK_LHM_STEP_W{1'b0}};
    end else begin
      case (ck_q)
        CK_IDLE: begin
          if (!ack_q && want_valid && (cur_q != want)) begin
            ck_q           <= CK_REQ;
            clk_step_o     <= want;
            clk_step_req_o <= 1'b1;
          end
        end
        CK_REQ: begin
          if (ack_q) begin
            ck_q           <= CK_DROP;
            cur_q          <= clk_step_o;
            clk_step_req_o <= 1'b0;
          end
        end
        default: begin
          if (!ack_q) begin
            ck_q <= CK_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- temperature handshake
  // temp_req_o falls two cycles after the sample, because the sample is
  // registered on its way in.
  wire temp_go = (st_q == ST_PREP) && !temp_have_q && !temp_req_o;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      temp_req_o  <= 1'b0;
      temp_have_q <= 1'b0;
      temp_q      <= {NK_LHM_TEMP_W{1'b0}};
    end else begin
      if (st_q == ST_IDLE) begin
        temp_have_q <= 1'b0;
      end
      if (temp_go) begin
        temp_req_o <= 1'b1;
      end else if (temp_req_o && temp_valid_q) begin
        temp_req_o  <= 1'b0;
        temp_have_q <= 1'b1;
        temp_q      <= temp_code_q;
      end
    end
  end

  // ==========================================================================
  // Pattern streaming
  // ==========================================================================

  // The control word is read first. Its HAS fields give the words still to
  // read, which then stream one per cycle, each sent the cycle after its read.
  reg [NK_LHM_PADDR_W-1:0] rd_addr_q;
  reg [2:0] rd_left_q;
  reg rd_wait_q;
  reg ctrl_next_q;
  reg [OPS-1:0] ops_q;
  reg [NK_LHM_PADDR_W-1:0] next_paddr_q;
  wire rd_issue = (st_q == ST_READ) && (rd_left_q != 3'd0);
  wire [OPS-1:0] ctrl_ops = {
    rp_rdata_i[NK_PAT_HAS_F],
    rp_rdata_i[NK_PAT_HAS_E1],
    1'b1,
    rp_rdata_i[NK_PAT_HAS_D],
    rp_rdata_i[NK_PAT_HAS_C],
    rp_rdata_i[NK_PAT_HAS_B],
    rp_rdata_i[NK_PAT_HAS_A]
  };
  wire [               2:0] ctrl_left = 3'd1 + {2'd0, ctrl_ops[0]} + {2'd0, ctrl_ops[1]} +
                                        {2'd0, ctrl_ops[2]} + {2'd0, ctrl_ops[3]} + {2'd0, ctrl_ops[5]} +
                                        {2'd0, ctrl_ops[6]};
  wire [               3:0] ctrl_len = {1'b0, ctrl_left} + 4'd1;
  reg [2:0] op_code;
  reg [OPS-1:0] op_low;
  wire word_last = rd_wait_q && !ctrl_next_q && ((ops_q & ~op_low) == {OPS{1'b0}});

  // Word code of the lowest operand still to come
  always @(*) begin : pick_operand
    integer n;
    op_code = NK_TW_E1;
    op_low  = {OPS{1'b0}};
    for (n = OPS - 1; n >= 0; n = n - 1) begin
      if (ops_q[n]) begin
        op_code   = n[2:0] + 3'd1;
        op_low    = {OPS{1'b0}};
        op_low[n] = 1'b1;
      end
    end
  end

  assign rp_re_o   = rd_issue;
  assign rp_addr_o = rd_addr_q;

  // ---------------------------------------------------------------- seeded operands
  // A control word with a SEED names the operands it leaves out: after the
  // stored words, operand k gets the (k + 1)th xorshift step of the seed.
  function automatic [63:0] seed_step;
    input [63:0] value;
    reg [63:0] mixed;
    begin
      mixed     = value ^ (value << 13);
      mixed     = mixed ^ (mixed >> 7);
      seed_step = mixed ^ (mixed << 17);
    end
  endfunction

  reg  [NK_PAT_SEED_W-1:0] seed_q;
  reg  [              3:0] named_q;
  reg  [             63:0] seed_word_q;
  reg  [              1:0] seed_op_q;
  wire [             63:0] seed_next = seed_step(seed_word_q);
  wire [             63:0] seed_start = {
    seed_q, seed_q ^ 16'h9e37, ~seed_q, seed_q ^ 16'h79b9
  };

  // ---------------------------------------------------------------- next pattern
  wire [NK_LHM_PIDX_W-1:0] pidx_inc = pidx_q + 1'b1;
  wire                     pidx_wrap = pidx_inc >= pat_count_i;

  // ==========================================================================
  // Visit sequence
  // ==========================================================================

  wire [ NK_TST_RES_W-1:0] answer = result_q[tile_q*NK_TST_RES_W+:NK_TST_RES_W];
  wire                     answered = done_q[tile_q];
  reg  [             15:0] wait_q;
  reg                      abort_sent_q;
  reg                      log_fail_q;
  reg  [       TIME_W-1:0] stamp_q;
  wire                     last_pattern = left_q == {{(NK_LHM_PIDX_W - 1) {1'b0}}, 1'b1};
  reg                      advance;

  always @(*) begin
    advance = 1'b0;
    if (st_q == ST_LOG && he_ready_i) begin
      advance = !log_fail_q || retest_q;
    end else if (st_q == ST_WAIT && answered && answer == NK_TST_ABORTED) begin
      advance = retest_q;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q         <= ST_IDLE;
      step_idx_q   <= 2'd0;
      retest_q     <= 1'b0;
      fail_seen_q  <= 1'b0;
      skipped_q    <= 1'b0;
      pend_q       <= 1'b0;
      report_q     <= 1'b0;
      retest_visit_q <= 1'b0;
      log_untested_q <= 1'b0;
      ut_set_o     <= 1'b0;
      ve_pend_o    <= 1'b0;
      rd_left_q    <= 3'd0;
      seed_op_q    <= 2'd0;
      rd_wait_q    <= 1'b0;
      ctrl_next_q  <= 1'b0;
      ops_q        <= {OPS{1'b0}};
      wait_q       <= 16'd0;
      abort_sent_q <= 1'b0;
      log_fail_q   <= 1'b0;
      tst_valid_o  <= 1'b0;
      tst_cmd_o    <= NK_TST_WORD;
      tst_idle_o   <= 8'd0;
      he_valid_o   <= 1'b0;
      fn_valid_o   <= 1'b0;
      ve_valid_o   <= 1'b0;
      ve_outcome_o <= NK_VO_CLEAN;
    end else begin
      tst_valid_o <= 1'b0;
      tst_idle_o  <= idle_i;
      ve_valid_o  <= 1'b0;
      ut_set_o    <= 1'b0;
      rd_wait_q   <= rd_issue;

      case (st_q)
        ST_IDLE: begin
          // A pending retest keeps the step list where it is
          if (vs_start_i) begin
            st_q           <= ST_PREP;
            retest_q       <= vs_retest_i;
            retest_visit_q <= vs_retest_i;
            report_q       <= vs_report_i;
            fail_seen_q    <= 1'b0;
            skipped_q      <= 1'b0;
            pend_q         <= 1'b0;
            log_untested_q <= 1'b0;
            if (!vs_retest_i) begin
              step_idx_q <= (step_idx_q >= steps_last) ? 2'd0 : step_idx_q + 2'd1;
            end
          end
        end

        // Temperature sample and test step
        ST_PREP: begin
          if (temp_have_q && ck_at_want) begin
            st_q <= ST_NEXT;
          end
        end

        // Read and send the pattern
        ST_NEXT: begin
          st_q        <= ST_READ;
          rd_left_q   <= 3'd1;
          ctrl_next_q <= 1'b1;
          ops_q       <= {OPS{1'b0}};
        end

        ST_READ: begin
          if (rd_issue) begin
            rd_left_q <= rd_left_q - 3'd1;
          end
          if (rd_wait_q) begin
            tst_valid_o <= 1'b1;
            tst_cmd_o   <= NK_TST_WORD;
            if (ctrl_next_q) begin
              ctrl_next_q <= 1'b0;
              ops_q       <= ctrl_ops;
              rd_left_q   <= ctrl_left;
            end else begin
              ops_q <= ops_q & ~op_low;
            end
          end
          if (word_last) begin
            st_q      <= (seed_q != {NK_PAT_SEED_W{1'b0}}) ? ST_SEED : ST_ARM;
            seed_op_q <= 2'd0;
          end
        end

        ST_SEED: begin
          tst_valid_o <= !named_q[seed_op_q];
          tst_cmd_o   <= NK_TST_WORD;
          seed_op_q   <= seed_op_q + 2'd1;
          if (seed_op_q == 2'd3) begin
            st_q <= ST_ARM;
          end
        end

        // Arm once the step is settled
        ST_ARM: begin
          if (ck_at_want) begin
            st_q         <= ST_WAIT;
            tst_valid_o  <= 1'b1;
            tst_cmd_o    <= NK_TST_ARM;
            wait_q       <= 16'd0;
            abort_sent_q <= 1'b0;
          end
        end

        ST_WAIT: begin
          if (wait_q != 16'hffff) begin
            wait_q <= wait_q + 16'd1;
          end
          if (!abort_sent_q && (wait_q >= timeout_i) && !answered) begin
            abort_sent_q <= 1'b1;
            tst_valid_o  <= 1'b1;
            tst_cmd_o    <= NK_TST_ABORT;
          end
          if (answered) begin
            log_fail_q <= answer == NK_TST_FAIL;
            if (answer == NK_TST_PASS || answer == NK_TST_FAIL) begin
              st_q       <= ST_LOG;
              he_valid_o <= 1'b1;
            end else if (!retest_q && report_q) begin
              skipped_q      <= 1'b1;
              log_untested_q <= 1'b1;
              st_q           <= ST_REPORT;
              he_valid_o     <= 1'b1;
            end else begin
              skipped_q <= !retest_q;
              pend_q    <= retest_q;
              st_q      <= ST_RETURN;
            end
          end
        end

        // Log the answer and decide what follows
        ST_LOG: begin
          if (he_ready_i) begin
            he_valid_o <= 1'b0;
            if (retest_q) begin
              fn_valid_o <= log_fail_q;
              st_q       <= log_fail_q ? ST_FENCE : ST_RETURN;
            end else if (log_fail_q) begin
              fail_seen_q <= 1'b1;
              retest_q    <= 1'b1;
              st_q        <= ST_NEXT;
            end else begin
              st_q <= last_pattern ? ST_RETURN : ST_NEXT;
            end
          end
        end

        // Untested report, logged as a fail is, so it is never dropped
        ST_REPORT: begin
          if (he_ready_i) begin
            he_valid_o     <= 1'b0;
            log_untested_q <= 1'b0;
            ut_set_o       <= 1'b1;
            st_q           <= ST_RETURN;
          end
        end

        ST_FENCE: begin
          if (fn_ready_i) begin
            fn_valid_o <= 1'b0;
            st_q       <= ST_RETURN;
          end
        end

        // Back to the nominal step, then the record is written
        ST_RETURN: begin
          if (ck_at_want) begin
            st_q         <= ST_IDLE;
            ve_valid_o   <= 1'b1;
            ve_pend_o    <= pend_q;
            if (retest_visit_q) begin
              ve_outcome_o <= NK_VO_RETEST;
            end else begin
              ve_outcome_o <= fail_seen_q ? NK_VO_FAIL : (skipped_q ? NK_VO_SKIP : NK_VO_CLEAN);
            end
          end
        end

        default: st_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------- visit data
  always @(posedge clk_i) begin
    if (st_q == ST_IDLE && vs_start_i) begin
      tile_q      <= vs_tile_i;
      slot_q      <= vs_slot_i;
      left_q      <= vs_count_i;
      pidx_q      <= vs_pidx_i;
      paddr_q     <= vs_paddr_i;
      test_step_q <= step_pick;
      tst_tile_o  <= vs_tile_i;
      tst_slot_o  <= vs_slot_i;
    end else if (advance) begin
      pidx_q  <= pidx_wrap ? {NK_LHM_PIDX_W{1'b0}} : pidx_inc;
      paddr_q <= pidx_wrap ? {NK_LHM_PADDR_W{1'b0}} : next_paddr_q;
      left_q  <= left_q - 1'b1;
    end
    if (st_q == ST_NEXT) begin
      rd_addr_q <= paddr_q;
    end else if (rd_issue) begin
      rd_addr_q <= rd_addr_q + 1'b1;
    end
    if (rd_wait_q) begin
      tst_data_o <= rp_rdata_i;
      tst_word_o <= ctrl_next_q ? NK_TW_CTRL : op_code;
    end
    if (rd_wait_q && ctrl_next_q) begin
      seed_q  <= rp_rdata_i[NK_PAT_SEED_LSB+:NK_PAT_SEED_W];
      named_q <= ctrl_ops[3:0];
    end
    if (st_q == ST_READ) begin
      seed_word_q <= seed_start;
    end else if (st_q == ST_SEED) begin
      seed_word_q <= seed_next;
      tst_data_o  <= seed_next;
      tst_word_o  <= {1'b0, seed_op_q} + 3'd1;
    end
    if (rd_wait_q && ctrl_next_q) begin
      next_paddr_q <= paddr_q + {{(NK_LHM_PADDR_W - 4) {1'b0}}, ctrl_len};
    end
    if (st_q == ST_WAIT && answered) begin
      stamp_q       <= mtime_q;
      ve_rt_pidx_o  <= pidx_q;
      ve_rt_paddr_o <= paddr_q;
    end
    if (st_q == ST_RETURN && ck_at_want) begin
      ve_pidx_o  <= pidx_q;
      ve_paddr_o <= paddr_q;
    end
  end

  // ---------------------------------------------------------------- history entry
  always @(*) begin
    he_entry_o                                       = {NK_HE_W{1'b0}};
    he_entry_o[TIME_W-1:0]                           = stamp_q;
    he_entry_o[TIME_W+NK_HE_TILE_LSB+:NK_TILE_ID_W]  = tile_q;
    he_entry_o[TIME_W+NK_HE_SLOT_LSB+:NK_LHM_SLOT_W] = slot_q;
    he_entry_o[TIME_W+NK_HE_FAIL]                    = log_fail_q;
    he_entry_o[TIME_W+NK_HE_PIDX_LSB+:NK_LHM_PIDX_W] = pidx_q;
    he_entry_o[TIME_W+NK_HE_STEP_LSB+:NK_LHM_STEP_W] = cur_q;
    he_entry_o[TIME_W+NK_HE_RETEST]                  = retest_q;
    he_entry_o[TIME_W+NK_HE_UNTESTED]                = log_untested_q;
    he_entry_o[TIME_W+NK_HE_TEMP_LSB+:NK_LHM_TEMP_W] = temp_q;
  end

  assign busy_o     = st_q != ST_IDLE;
  assign visit_o    = vs_start_i && (st_q == ST_IDLE);
  assign skip_o     = (st_q == ST_WAIT) && answered && (answer == NK_TST_ABORTED);
  assign cur_step_o = cur_q;
  assign fn_tile_o  = tile_q;
  assign fn_slot_o  = slot_q;

endmodule
