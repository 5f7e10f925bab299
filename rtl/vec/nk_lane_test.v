// ============================================================================
// nk_lane_test.v : lane test register, input multiplexer and compare
// ============================================================================

module nk_lane_test (
    clk_i,
    clk_unit_i,
    rst_ni,
    tst_valid_i,
    tst_cmd_i,
    tst_word_i,
    tst_data_i,
    tst_idle_i,
    tst_done_o,
    tst_result_o,
    unit_idle_i,
    work_pending_i,
    busy_o,
    sel_test_o,
    on_test_i,
    alu_fire_i,
    alu_entry_i,
    alu_a_i,
    alu_b_i,
    alu_c_i,
    lane_idx_i,
    alu_fire_o,
    alu_entry_o,
    alu_a_o,
    alu_b_o,
    alu_c_o,
    lane_idx_o,
    alu_push_i,
    alu_data_i,
    alu_sat_i,
    mac_go_i,
    mac_entry_i,
    mac_a_i,
    mac_b_i,
    mac_c_i,
    mac_d_i,
    mac_go_o,
    mac_entry_o,
    mac_a_o,
    mac_b_o,
    mac_c_o,
    mac_d_o,
    mac_busy_i,
    mac_push_i,
    mac_data_i,
    mac_sat_i
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lhm.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ARMED = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_BACK = 3'd3;
  localparam [2:0] ST_SETTLE = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  localparam WAIT_W = $clog2(NK_LN_CAPTURE_WAIT + 1);
  localparam SETTLE_W = $clog2(NK_LN_SETTLE + 1);
  localparam OPERANDS = 6;

  input wire clk_i;
  input wire clk_unit_i;
  input wire rst_ni;
  input wire tst_valid_i;
  input wire [NK_TST_CMD_W-1:0] tst_cmd_i;
  input wire [NK_TST_WCODE_W-1:0] tst_word_i;
  input wire [NK_LANE_W-1:0] tst_data_i;
  input wire [NK_LN_IDLE_W-1:0] tst_idle_i;
  output reg tst_done_o;
  output reg [NK_TST_RES_W-1:0] tst_result_o;
  input wire unit_idle_i;
  input wire work_pending_i;
  output reg busy_o;
  output reg sel_test_o;
  input wire on_test_i;
  input wire alu_fire_i;
  input wire [NK_LN_AQ_W-1:0] alu_entry_i;
  input wire [NK_LANE_W-1:0] alu_a_i;
  input wire [NK_LANE_W-1:0] alu_b_i;
  input wire [NK_LANE_W-1:0] alu_c_i;
  input wire [1:0] lane_idx_i;
  output wire alu_fire_o;
  output wire [NK_LN_AQ_W-1:0] alu_entry_o;
  output wire [NK_LANE_W-1:0] alu_a_o;
  output wire [NK_LANE_W-1:0] alu_b_o;
  output wire [NK_LANE_W-1:0] alu_c_o;
  output wire [1:0] lane_idx_o;
  input wire alu_push_i;
  input wire [NK_LANE_W-1:0] alu_data_i;
  input wire alu_sat_i;
  input wire mac_go_i;
  input wire [NK_LN_MQ_W-1:0] mac_entry_i;
  input wire [NK_LANE_W-1:0] mac_a_i;
  input wire [NK_LANE_W-1:0] mac_b_i;
  input wire [NK_LANE_W-1:0] mac_c_i;
  input wire [NK_LANE_W-1:0] mac_d_i;
  output wire mac_go_o;
  output wire [NK_LN_MQ_W-1:0] mac_entry_o;
  output wire [NK_LANE_W-1:0] mac_a_o;
  output wire [NK_LANE_W-1:0] mac_b_o;
  output wire [NK_LANE_W-1:0] mac_c_o;
  output wire [NK_LANE_W-1:0] mac_d_o;
  input wire mac_busy_i;
  input wire mac_push_i;
  input wire [2*NK_LANE_W-1:0] mac_data_i;
  input wire mac_sat_i;

  reg [2:0] state_q;

  // ==========================================================================
  // Test register
  // ==========================================================================

  wire word_cmd = tst_valid_i && (tst_cmd_i == NK_TST_WORD) && (state_q == ST_IDLE);
  wire ctrl_cmd = word_cmd && (tst_word_i == NK_TW_CTRL);
  wire arm_cmd = tst_valid_i && (tst_cmd_i == NK_TST_ARM);
  wire abort_cmd = tst_valid_i && (tst_cmd_i == NK_TST_ABORT);

  // A control word clears every other word, so an operand that the pattern
  // does not name is zero.
  wire [NK_LANE_W-1:0] operand_data = tst_data_i & {NK_LANE_W{!ctrl_cmd}};
  wire clk_ctrl;
  reg [NK_PAT_CTRL_W-1:0] ctrl_q;
  wire [OPERANDS*NK_LANE_W-1:0] operands;

  nk_clk_gate u_ctrl_gate (
      .clk_i(clk_i),
      .en_i (ctrl_cmd),
      .clk_o(clk_ctrl)
  );

  always @(posedge clk_ctrl) begin
    ctrl_q <= tst_data_i[NK_PAT_CTRL_W-1:0];
  end

  genvar word;
  generate
    for (word = 0; word < OPERANDS; word = word + 1) begin : g_word
      localparam [NK_TST_WCODE_W-1:0] CODE = word + 1;
      wire                 clk_word;
      reg  [NK_LANE_W-1:0] word_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (word_cmd && ((tst_word_i == CODE) || (tst_word_i == NK_TW_CTRL))),
          .clk_o(clk_word)
      );

      always @(posedge clk_word) begin
        word_q <= operand_data;
      end

      assign operands[word*NK_LANE_W+:NK_LANE_W] = word_q;
    end
  endgenerate

  wire [NK_LANE_W-1:0] pat_a = operands[0*NK_LANE_W+:NK_LANE_W];
  wire [NK_LANE_W-1:0] pat_b = operands[1*NK_LANE_W+:NK_LANE_W];
  wire [NK_LANE_W-1:0] pat_c = operands[2*NK_LANE_W+:NK_LANE_W];
  wire [NK_LANE_W-1:0] pat_d = operands[3*NK_LANE_W+:NK_LANE_W];
  wire [NK_LANE_W-1:0] pat_e0 = operands[4*NK_LANE_W+:NK_LANE_W];
  wire [NK_LANE_W-1:0] pat_e1 = operands[5*NK_LANE_W+:NK_LANE_W];

  // ---------------------------------------------------------------- position word
  wire clk_position;
  reg [NK_PAT_F_W-1:0] position_q;

  nk_clk_gate u_position_gate (
      .clk_i(clk_i),
      .en_i (word_cmd && ((tst_word_i == NK_TW_F) || (tst_word_i == NK_TW_CTRL))),
      .clk_o(clk_position)
  );

  always @(posedge clk_position) begin
    position_q <= operand_data[NK_PAT_F_W-1:0];
  end

  // ---------------------------------------------------------------- pattern fields
  wire [NK_LN_OP_W-1:0] pat_op = ctrl_q[NK_PAT_OP+:NK_LN_OP_W];
  wire pat_mac = ctrl_q[NK_PAT_UNIT];
  wire pat_red = !pat_mac && (pat_op >= NK_ALU_REDSUM) && (pat_op <= NK_ALU_WREDSUM);

  // Divides are never run, because they can take longer than a test may.
  wire pat_runs = pat_mac ? (pat_op <= NK_MAC_SMUL) :
      ((pat_op < NK_ALU_DIVU) || ((pat_op >= NK_ALU_MAND) && (pat_op <= NK_ALU_MXNOR)) || pat_red);

  // Without a position word the test runs word 0 of lane 0 with every
  // element in the body and active.
  wire [NK_PAT_F_W-1:0] position = ctrl_q[NK_PAT_HAS_F] ? position_q : {
    7'd64, 7'd0, 2'd0, 7'd0, 1'b0, 8'hff
  };
  wire [1:0] pat_lane = position[NK_PAT_F_LANE+:2];

  // A test word is always the first of its instruction, so it never reads
  // what an earlier word left in the ALU. A reduction runs a second word
  // with FIRST clear, which reads the partial result of the first, and is
  // never the last, so no partial result reaches the cross-lane network.
  wire started;
  reg [NK_LN_AQ_W-1:0] test_alu_entry;
  reg [NK_LN_MQ_W-1:0] test_mac_entry;

  always @* begin
    test_alu_entry = {NK_LN_AQ_W{1'b0}};
    test_alu_entry[NK_LN_A_OP+:NK_LN_OP_W] = pat_op;
    test_alu_entry[NK_LN_A_SEW+:NK_SEW_W] = ctrl_q[NK_PAT_SEW+:NK_SEW_W];
    test_alu_entry[NK_LN_A_VXRM+:NK_VXRM_W] = ctrl_q[NK_PAT_VXRM+:NK_VXRM_W];
    test_alu_entry[NK_LN_A_VM] = position[NK_PAT_F_VM];
    test_alu_entry[NK_LN_A_PART+:NK_LN_PART_W] = ctrl_q[NK_PAT_PART+:NK_LN_PART_W];
    test_alu_entry[NK_LN_A_FIRST] = !started;
    test_alu_entry[NK_LN_A_LAST] = !pat_red;
    test_alu_entry[NK_LN_A_MIDX+:NK_LN_MIDX_W] = position[NK_PAT_F_MIDX+:NK_LN_MIDX_W];
    test_alu_entry[NK_LN_A_EN+:8] = position[NK_PAT_F_EN+:8];
    test_alu_entry[NK_LN_A_V0+:8] = ctrl_q[NK_PAT_MASK+:8];
    test_alu_entry[NK_LN_A_RANGE+NK_LN_R_LO+:NK_LN_BOUND_W] = position[NK_PAT_F_LO+:NK_LN_BOUND_W];
    test_alu_entry[NK_LN_A_RANGE+NK_LN_R_HI+:NK_LN_BOUND_W] = position[NK_PAT_F_HI+:NK_LN_BOUND_W];

    test_mac_entry = {NK_LN_MQ_W{1'b0}};
    test_mac_entry[NK_LN_M_OP+:NK_LN_OP_W] = pat_op;
    test_mac_entry[NK_LN_M_SEW+:NK_SEW_W] = ctrl_q[NK_PAT_SEW+:NK_SEW_W];
    test_mac_entry[NK_LN_M_VXRM+:NK_VXRM_W] = ctrl_q[NK_PAT_VXRM+:NK_VXRM_W];
    test_mac_entry[NK_LN_M_EN+:8] = position[NK_PAT_F_EN+:8];
  end

  // ==========================================================================
  // Input multiplexer
  // ==========================================================================

  // The ALU and MAC get no functional fire while busy_o is high, because
  // their queues were empty at the start and stay closed, so the test
  // fire is simply added.
  wire repeated;
  wire test_first = busy_o && on_test_i && !started;
  wire test_second = busy_o && on_test_i && started && pat_red && !repeated;
  wire test_fire = (test_first && !pat_mac) || test_second;
  wire test_go = pat_mac && (test_first || (started && mac_busy_i));

  assign alu_fire_o  = alu_fire_i || test_fire;
  assign alu_entry_o = busy_o ? test_alu_entry : alu_entry_i;
  assign alu_a_o     = busy_o ? pat_b : alu_a_i;
  assign alu_b_o     = busy_o ? pat_a : alu_b_i;
  assign alu_c_o     = busy_o ? pat_c : alu_c_i;
  assign lane_idx_o  = busy_o ? pat_lane : lane_idx_i;

  assign mac_go_o    = mac_go_i || test_go;
  assign mac_entry_o = busy_o ? test_mac_entry : mac_entry_i;
  assign mac_a_o     = busy_o ? pat_b : mac_a_i;
  assign mac_b_o     = busy_o ? pat_a : mac_b_i;
  assign mac_c_o     = busy_o ? pat_c : mac_c_i;
  assign mac_d_o     = busy_o ? pat_d : mac_d_i;

  // ==========================================================================
  // Run and capture, clocked with the unit
  // ==========================================================================

  // These registers run on whichever clock the selector gives the unit.
  // busy_o changes only while that is clk_i, so it is safe to read here.
  // Once fired, a multi-pass multiply keeps its passes going on either
  // clock, so a late switch back can never leave it half done.
  // The first push of a reduction is that of its first word and is skipped.
  reg  started_q;
  reg  repeated_q;
  reg  skipped_q;
  reg  captured_q;
  wire push = pat_mac ? mac_push_i : alu_push_i;
  wire capture = started_q && !captured_q && push && (skipped_q || !pat_red);

  assign started  = started_q;
  assign repeated = repeated_q;

  always @(posedge clk_unit_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q  <= 1'b0;
      repeated_q <= 1'b0;
      skipped_q  <= 1'b0;
      captured_q <= 1'b0;
    end else if (!busy_o) begin
      started_q  <= 1'b0;
      repeated_q <= 1'b0;
      skipped_q  <= 1'b0;
      captured_q <= 1'b0;
    end else begin
      if (test_first) begin
        started_q <= 1'b1;
      end
      if (test_second) begin
        repeated_q <= 1'b1;
      end
      if (started_q && push) begin
        skipped_q <= 1'b1;
      end
      if (capture) begin
        captured_q <= 1'b1;
      end
    end
  end

  // tst_cap_q holds {saturation flag, upper word, lower word}. Testbench
  // wear-out models force it by name while tst_cap_seen_q is high.
  wire                 clk_capture;
  reg  [2*NK_LANE_W:0] tst_cap_q;

  nk_clk_gate u_capture_gate (
      .clk_i(clk_unit_i),
      .en_i (capture),
      .clk_o(clk_capture)
  );

  always @(posedge clk_capture) begin
    tst_cap_q <= {
      pat_mac ? mac_sat_i : alu_sat_i,
      mac_data_i[2*NK_LANE_W-1:NK_LANE_W] & {NK_LANE_W{pat_mac}},
      pat_mac ? mac_data_i[NK_LANE_W-1:0] : alu_data_i
    };
  end

  wire [NK_LANE_W-1:0] result_lo = tst_cap_q[NK_LANE_W-1:0];
  wire [NK_LANE_W-1:0] result_hi = tst_cap_q[2*NK_LANE_W-1:NK_LANE_W];
  wire                 result_sat = tst_cap_q[2*NK_LANE_W];

  // ==========================================================================
  // Control on clk_i
  // ==========================================================================

  wire                 on_test_sync;
  wire                 captured_sync;

  nk_sync u_on_test_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (on_test_i),
      .q_o   (on_test_sync)
  );

  nk_sync u_captured_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (captured_q),
      .q_o   (captured_sync)
  );

  // ---------------------------------------------------------------- idle counter
  reg [NK_LN_IDLE_W-1:0] idle_count_q;
  wire idle_now = unit_idle_i && !work_pending_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= {NK_LN_IDLE_W{1'b0}};
    end else if (busy_o || !idle_now) begin
      idle_count_q <= {NK_LN_IDLE_W{1'b0}};
    end else if (idle_count_q != {NK_LN_IDLE_W{1'b1}}) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  // The start cycle has no micro-operation presented, so the test never
  // takes the cycle of a waiting one, and the readies drop from the next.
  wire start = (state_q == ST_ARMED) && !abort_cmd && idle_now &&
      (idle_count_q >= tst_idle_i) && !captured_sync;

  // ---------------------------------------------------------------- compare
  wire match = (result_lo == pat_e0) &&
      (!ctrl_q[NK_PAT_HAS_E1] || (result_hi == pat_e1)) &&
      (result_sat == ctrl_q[NK_PAT_SAT]);

  // ---------------------------------------------------------------- sequence
  // The selector is left for clk_i when the capture has been seen, when
  // the test clock has not arrived within NK_LN_CLOCK_WAIT cycles, or when
  // it has and the capture has not been seen within NK_LN_CAPTURE_WAIT
  // cycles of the start. wait_q counts the cycles of ST_RUN from the start.
  // After the selector reports the test clock off, NK_LN_SETTLE more cycles
  // cover the selector's own synchronizer, which may resolve a cycle later
  // than this one.
  //
  // A test that left ST_RUN on the capture limit answers FAIL, even if the
  // unit pushes later. A unit that took the pattern just before the clock
  // wait ran out finishes it on clk_i, and its capture is compared. Back on
  // clk_i, a unit that is empty without a capture has no push left, and the
  // test answers FAIL.
  //
  // Work that reaches the lane before the capture makes the test yield. The
  // select is dropped only once the test clock has been seen on, so the
  // selector never sees a select pulse shorter than its own handshake. A
  // yielded test is not answered and is armed again, unless an ABORT came
  // while it ran.
  reg [WAIT_W-1:0] wait_q;
  reg [SETTLE_W-1:0] settle_q;
  reg clock_seen_q;
  reg yield_req_q;
  reg yielded_q;
  reg abort_seen_q;
  reg tst_cap_seen_q;

  wire clock_on = clock_seen_q || on_test_sync;
  wire clock_lost = !clock_seen_q && !on_test_sync && (wait_q == NK_LN_CLOCK_WAIT);
  wire capture_late = clock_on && (wait_q == NK_LN_CAPTURE_WAIT);
  // In ST_DRAIN of a test that did not yield: only the capture limit leaves
  // ST_RUN with the clock seen and without the capture seen.
  wire timed_out = clock_seen_q && !tst_cap_seen_q;
  wire yield_now = (yield_req_q || work_pending_i) && clock_on && !captured_sync;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_IDLE;
      busy_o         <= 1'b0;
      sel_test_o     <= 1'b0;
      wait_q         <= {WAIT_W{1'b0}};
      settle_q       <= {SETTLE_W{1'b0}};
      clock_seen_q   <= 1'b0;
      yield_req_q    <= 1'b0;
      yielded_q      <= 1'b0;
      abort_seen_q   <= 1'b0;
      tst_cap_seen_q <= 1'b0;
      tst_done_o     <= 1'b0;
      tst_result_o   <= NK_TST_PASS;
    end else begin
      tst_done_o <= 1'b0;
      if (busy_o && abort_cmd) begin
        abort_seen_q <= 1'b1;
      end
      case (state_q)
        ST_IDLE: begin
          if (arm_cmd && pat_runs) begin
            state_q <= ST_ARMED;
          end else if (arm_cmd) begin
            tst_done_o   <= 1'b1;
            tst_result_o <= NK_TST_FAIL;
          end
        end
        ST_ARMED: begin
          if (abort_cmd) begin
            state_q      <= ST_IDLE;
            tst_done_o   <= 1'b1;
            tst_result_o <= NK_TST_ABORTED;
          end else if (start) begin
            state_q      <= ST_RUN;
            busy_o       <= 1'b1;
            sel_test_o   <= 1'b1;
            wait_q       <= {WAIT_W{1'b0}};
            clock_seen_q <= 1'b0;
            yield_req_q  <= 1'b0;
            yielded_q    <= 1'b0;
            abort_seen_q <= 1'b0;
          end
        end
        ST_RUN: begin
          if (on_test_sync) begin
            clock_seen_q <= 1'b1;
          end
          if (wait_q != NK_LN_CAPTURE_WAIT) begin
            wait_q <= wait_q + 1'b1;
          end
          if (work_pending_i) begin
            yield_req_q <= 1'b1;
          end
          if (captured_sync || clock_lost || capture_late) begin
            state_q        <= ST_BACK;
            sel_test_o     <= 1'b0;
            tst_cap_seen_q <= captured_sync;
          end else if (yield_now) begin
            state_q    <= ST_BACK;
            sel_test_o <= 1'b0;
            yielded_q  <= 1'b1;
          end
        end
        ST_BACK: begin
          if (!on_test_sync) begin
            state_q  <= ST_SETTLE;
            settle_q <= {SETTLE_W{1'b0}};
          end
        end
        ST_SETTLE: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == NK_LN_SETTLE - 1) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          // Back on clk_i: the run registers are synchronous again.
          if (unit_idle_i && yielded_q) begin
            state_q <= (abort_seen_q || abort_cmd) ? ST_IDLE : ST_ARMED;
            busy_o  <= 1'b0;
            if (abort_seen_q || abort_cmd) begin
              tst_done_o   <= 1'b1;
              tst_result_o <= NK_TST_ABORTED;
            end
          end else if (unit_idle_i) begin
            state_q        <= ST_IDLE;
            busy_o         <= 1'b0;
            tst_cap_seen_q <= 1'b0;
            tst_done_o     <= 1'b1;
            tst_result_o   <= (captured_q && match && !timed_out) ? NK_TST_PASS : NK_TST_FAIL;
          end
        end
        default: begin
          state_q        <= ST_IDLE;
          busy_o         <= 1'b0;
          sel_test_o     <= 1'b0;
          tst_cap_seen_q <= 1'b0;
        end
      endcase
    end
  end

  wire unused_bits = ^{ctrl_q[NK_PAT_MASK-1:NK_PAT_HAS_F+1], ctrl_q[NK_PAT_HAS_D:NK_PAT_HAS_A]};

endmodule
