// ============================================================================
// tb_lane.sv : lane array testbench against the C reference model
// ============================================================================

module tb_lane;

  import "DPI-C" function int lt_start(input string name);
  import "DPI-C" function int lt_next(
    output int kind,
    output bit [159:0] uop,
    output bit [255:0] data,
    output bit [31:0] be,
    output int addr,
    output longint rmask,
    output longint wmask,
    output int map
  );
  import "DPI-C" function void lt_done(
    input int port,
    input int tag,
    input int sat,
    input longint data
  );
  import "DPI-C" function void lt_flush(input int first);
  import "DPI-C" function int lt_pending(input int port);
  import "DPI-C" function void lt_compare(
    input int addr,
    input bit [255:0] data
  );
  import "DPI-C" function void lt_fail(input string what);
  import "DPI-C" function void lt_perf(
    input int cycles,
    input int uops
  );
  import "DPI-C" function int lt_report();
  import "DPI-C" function void lt_pattern(
    input int index,
    output bit [511:0] words,
    output int sent,
    output int slot,
    output int idle,
    output int abort_after,
    output int reset_after,
    output int stuck_push
  );
  import "DPI-C" function void lt_test_answer(
    input int index,
    input int result
  );

  localparam int IT_END = 0;
  localparam int IT_LSW = 1;
  localparam int IT_ALU = 2;
  localparam int IT_MAC = 3;
  localparam int IT_XL = 4;
  localparam int IT_CHECK = 5;
  localparam int IT_MAP = 6;
  localparam int IT_RESET = 7;
  localparam int IT_PERF_BEGIN = 8;
  localparam int IT_PERF_END = 9;
  localparam int IT_TEST = 10;
  localparam int IT_COPY = 11;
  localparam int IT_TEST_CLOCK = 12;
  localparam int IT_FENCE = 13;
  localparam int IT_WAIT = 14;
  localparam int IT_BUSY = 15;

  localparam int TST_WORD = 0;
  localparam int TST_ARM = 1;
  localparam int TST_ABORT = 2;

  // Test answers may leave a lane at most this many cycles after the start.
  localparam int TEST_LIMIT = 64;

  // About twice the 162,487 cycles of a full run, so that a hang ends within
  // the wall-clock limit of a planted fault's run on a loaded machine.
  localparam int WATCHDOG = 300_000;

  // ==========================================================================
  // Clock, reset and the design
  // ==========================================================================

  logic clk = 1'b0;
  logic clk_test = 1'b0;
  logic rst_n = 1'b1;

  // Reset falls before the first clock edge, so the asynchronous reset of
  // the ready flip-flops acts at once, as at power-on.
  initial #1 rst_n = 1'b0;

  // The test clock's half period is set per test; it is never slower than clk.
  int   test_half = 4;

  always #5 clk = ~clk;

  /* verilator lint_off ZERODLY */
  always #(test_half) clk_test = ~clk_test;
  /* verilator lint_on ZERODLY */

  logic [11:0] lane_map;
  logic [ 4:0] lane_idle;
  logic alu_valid = 1'b0, alu_ready;
  logic [129:0] alu_uop = '0;
  logic mac_valid = 1'b0, mac_ready;
  logic [129:0] mac_uop = '0;
  logic xl_valid = 1'b0, xl_ready;
  logic [136:0] xl_uop = '0;
  logic alu_done, alu_done_sat, mac_done, mac_done_sat, xl_done, vxsat;
  logic [1:0] alu_done_tag, mac_done_tag, xl_done_tag;
  logic [63:0] xl_done_data;
  logic ls_rd_valid = 1'b0, ls_rd_ready, ls_rd_data_valid;
  logic ls_rd_data_ready;
  logic [5:0] ls_rd_addr = '0;
  logic [255:0] ls_rd_data;
  logic ls_wr_valid = 1'b0, ls_wr_ready, ls_wr_done;
  logic [  5:0] ls_wr_addr = '0;
  logic [255:0] ls_wr_data = '0;
  logic [ 31:0] ls_wr_be = '0;
  logic copy_valid = 1'b0, copy_ready, copy_done;
  logic [2:0] copy_from = '0, copy_to = '0;
  logic tst_valid = 1'b0;
  logic [2:0] tst_slot = '0;
  logic [1:0] tst_cmd = '0;
  logic [2:0] tst_word = '0;
  logic [63:0] tst_data = '0;
  logic [7:0] tst_idle = '0;
  logic vec_busy = 1'b0;
  int busy_pulses = 0;
  logic tst_done;
  logic [1:0] tst_result;

  // The lane map reaches the array through the spare sequencer, which
  // shares the copy port with the testbench's own copies.
  logic map_req = 1'b0, map_copy = 1'b0, map_ack;
  logic [2:0] map_from = '0, map_to = '0;
  logic [11:0] map_new = 12'b011_010_001_000;
  logic fence_req, fence_ack = 1'b0;
  int   fence_start;
  int   fence_queued = 0;
  bit   fence_open = 1'b0;
  bit   fence_copy = 1'b0;
  logic spare_copy_valid;
  logic [2:0] spare_copy_from, spare_copy_to;

  nk_xlane_spare u_spare (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .map_req_i   (map_req),
      .map_copy_i  (map_copy),
      .map_from_i  (map_from),
      .map_to_i    (map_to),
      .map_i       (map_new),
      .map_ack_o   (map_ack),
      .fence_req_o (fence_req),
      .fence_ack_i (fence_ack),
      .copy_valid_o(spare_copy_valid),
      .copy_ready_i(copy_ready),
      .copy_from_o (spare_copy_from),
      .copy_to_o   (spare_copy_to),
      .copy_done_i (copy_done),
      .lane_idle_i (lane_idle),
      .lane_map_o  (lane_map)
  );

  nk_lane_array u_dut (
      .clk_i             (clk),
      .clk_test_i        (clk_test),
      .rst_ni            (rst_n),
      .tile_id_i         (4'd0),
      .vec_busy_i        (vec_busy),
      .lane_map_i        (lane_map),
      .lane_idle_o       (lane_idle),
      .alu_valid_i       (alu_valid),
      .alu_ready_o       (alu_ready),
      .alu_uop_i         (alu_uop),
      .mac_valid_i       (mac_valid),
      .mac_ready_o       (mac_ready),
      .mac_uop_i         (mac_uop),
      .xl_valid_i        (xl_valid),
      .xl_ready_o        (xl_ready),
      .xl_uop_i          (xl_uop),
      .alu_done_o        (alu_done),
      .alu_done_tag_o    (alu_done_tag),
      .alu_done_sat_o    (alu_done_sat),
      .mac_done_o        (mac_done),
      .mac_done_tag_o    (mac_done_tag),
      .mac_done_sat_o    (mac_done_sat),
      .xl_done_o         (xl_done),
      .xl_done_tag_o     (xl_done_tag),
      .xl_done_data_o    (xl_done_data),
      .vxsat_o           (vxsat),
      .ls_rd_valid_i     (ls_rd_valid),
      .ls_rd_ready_o     (ls_rd_ready),
      .ls_rd_addr_i      (ls_rd_addr),
      .ls_rd_data_valid_o(ls_rd_data_valid),
      .ls_rd_data_ready_i(ls_rd_data_ready),
      .ls_rd_data_o      (ls_rd_data),
      .ls_wr_valid_i     (ls_wr_valid),
      .ls_wr_ready_o     (ls_wr_ready),
      .ls_wr_addr_i      (ls_wr_addr),
      .ls_wr_data_i      (ls_wr_data),
      .ls_wr_be_i        (ls_wr_be),
      .ls_wr_done_o      (ls_wr_done),
      .copy_valid_i      (copy_valid || spare_copy_valid),
      .copy_ready_o      (copy_ready),
      .copy_from_i       (spare_copy_valid ? spare_copy_from : copy_from),
      .copy_to_i         (spare_copy_valid ? spare_copy_to : copy_to),
      .copy_done_o       (copy_done),
      .tst_valid_i       (tst_valid),
      .tst_slot_i        (tst_slot),
      .tst_cmd_i         (tst_cmd),
      .tst_word_i        (tst_word),
      .tst_data_i        (tst_data),
      .tst_idle_i        (tst_idle),
      .tst_done_o        (tst_done),
      .tst_result_o      (tst_result)
  );

  // ==========================================================================
  // Hazard scoreboard
  // ==========================================================================

  // Every issued item holds its read and write words until its done, so an
  // item is issued only when it does not race an older one on a word.
  typedef struct {
    longint rmask;
    longint wmask;
  } masks_t;

  masks_t outstanding[4][$];
  int accepted_at[4][$];
  int min_latency[4] = '{1000, 1000, 1000, 1000};
  int pending_read[64];
  int pending_write[64];
  int cycle = 0;
  int perf_start = 0;
  int perf_uops = 0;
  bit in_perf = 1'b0;
  int read_addr_q[$];
  bit trace = 1'b0;

  // Queue sizing figures: cycles a port held valid without ready, and the
  // VRF read requests of lane 0 that a bank conflict kept waiting.
  int stall[5] = '{0, 0, 0, 0, 0};
  int bank_asked = 0;
  int bank_waited = 0;

  function automatic void hold(int port, longint rmask, longint wmask);
    masks_t m;
    m.rmask = rmask;
    m.wmask = wmask;
    outstanding[port].push_back(m);
    accepted_at[port].push_back(cycle);
    for (int w = 0; w < 64; w++) begin
      if (rmask[w]) pending_read[w]++;
      if (wmask[w]) pending_write[w]++;
    end
  endfunction

  function automatic void release_port(int port);
    masks_t m;
    if (outstanding[port].size() == 0) begin
      lt_fail($sformatf("done on port %0d with nothing outstanding", port));
      return;
    end
    m = outstanding[port].pop_front();
    if (cycle - accepted_at[port][0] < min_latency[port]) begin
      min_latency[port] = cycle - accepted_at[port][0];
    end
    void'(accepted_at[port].pop_front());
    for (int w = 0; w < 64; w++) begin
      if (m.rmask[w]) pending_read[w]--;
      if (m.wmask[w]) pending_write[w]--;
    end
  endfunction

  // A done in this cycle already counts, because a dependent micro-operation
  // may be accepted in the cycle of the done.
  function automatic bit clear_to_issue(longint rmask, longint wmask);
    int reads[64];
    int writes[64];
    bit [3:0] done_now;
    done_now = {ls_wr_done, xl_done, mac_done, alu_done};
    for (int w = 0; w < 64; w++) begin
      reads[w]  = pending_read[w];
      writes[w] = pending_write[w];
    end
    for (int port = 0; port < 4; port++) begin
      if (done_now[port] && outstanding[port].size() != 0) begin
        for (int w = 0; w < 64; w++) begin
          if (outstanding[port][0].rmask[w]) reads[w]--;
          if (outstanding[port][0].wmask[w]) writes[w]--;
        end
      end
    end
    for (int w = 0; w < 64; w++) begin
      if (rmask[w] && writes[w] != 0) return 1'b0;
      if (wmask[w] && (writes[w] != 0 || reads[w] != 0)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit all_done();
    for (int port = 0; port < 4; port++) begin
      if (outstanding[port].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void flush_scoreboard();
    for (int port = 0; port < 4; port++) begin
      outstanding[port].delete();
      accepted_at[port].delete();
    end
    for (int w = 0; w < 64; w++) begin
      pending_read[w]  = 0;
      pending_write[w] = 0;
    end
    read_addr_q.delete();
  endfunction

  // ---------------------------------------------------------------- test and copy state
  bit test_running = 1'b0;
  int test_index = 0;
  bit answer_seen = 1'b0;
  int answer_result = 0;
  bit copy_running = 1'b0;
  bit copy_seen = 1'b0;
  int tests_answered = 0;
  int longest_busy = 0;
  int longest_wait = 0;
  int longest_copy = 0;
  int longest_fence = 0;
  int fences = 0;
  int wait_run = 0;
  int busy_run[5] = '{0, 0, 0, 0, 0};
  logic [4:0] lane_busy;

  assign lane_busy = {
    u_dut.g_lane[4].u_lane.tst_busy,
    u_dut.g_lane[3].u_lane.tst_busy,
    u_dut.g_lane[2].u_lane.tst_busy,
    u_dut.g_lane[1].u_lane.tst_busy,
    u_dut.g_lane[0].u_lane.tst_busy
  };

  // ---------------------------------------------------------------- yields
  int yields = 0;
  logic [4:0] lane_yielded;
  logic [4:0] lane_yielded_q = '0;

  assign lane_yielded = {
    u_dut.g_lane[4].u_lane.u_test.yielded_q,
    u_dut.g_lane[3].u_lane.u_test.yielded_q,
    u_dut.g_lane[2].u_lane.u_test.yielded_q,
    u_dut.g_lane[1].u_lane.u_test.yielded_q,
    u_dut.g_lane[0].u_lane.u_test.yielded_q
  };

  always @(posedge clk) begin
    lane_yielded_q <= lane_yielded;
    yields <= yields + $countones(lane_yielded & ~lane_yielded_q);
  end

  // ---------------------------------------------------------------- stuck result push
  // While a test marked so runs on slot s, the result pushes of that lane's
  // ALU and MAC reach its nk_lane_test as 0. The write-back queues take no
  // push during a test, so only the capture misses them.
  logic [4:0] stuck_push = '0;

  for (genvar s = 0; s < 5; s++) begin : g_stuck
    always @(negedge clk) begin
      if (stuck_push[s] && lane_busy[s]) begin
        force u_dut.g_lane[s].u_lane.u_test.alu_push_i = 1'b0;
        force u_dut.g_lane[s].u_lane.u_test.mac_push_i = 1'b0;
      end else begin
        release u_dut.g_lane[s].u_lane.u_test.alu_push_i;
        release u_dut.g_lane[s].u_lane.u_test.mac_push_i;
      end
    end
  end

  // ---------------------------------------------------------------- read data backpressure
  // nk_vlsu refuses read data in every third cycle.
  always @(negedge clk) ls_rd_data_ready <= (cycle % 3) != 2;

  // ---------------------------------------------------------------- nk_vseq at a fence
  // Dispatch stops while fence_req is high. The sequencer answers with a
  // one-cycle pulse once nothing it issued is outstanding and every lane is
  // idle, as nk_vseq does.
  always @(negedge clk) begin
    fence_ack <= rst_n && fence_req && (fence_queued == 0) && all_done() && (lane_idle == 5'b11111) &&
        !fence_ack;
  end

  // ---------------------------------------------------------------- completion monitor
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (alu_done) begin
        lt_done(0, int'(alu_done_tag), int'(alu_done_sat), 0);
        release_port(0);
      end
      if (mac_done) begin
        lt_done(1, int'(mac_done_tag), int'(mac_done_sat), 0);
        release_port(1);
      end
      if (xl_done) begin
        lt_done(2, int'(xl_done_tag), 0, xl_done_data);
        release_port(2);
      end
      if (ls_wr_done) begin
        release_port(3);
      end
      if (tst_done) begin
        if (!test_running || answer_seen) lt_fail("test answer with no ARM outstanding");
        answer_seen   = 1'b1;
        answer_result = int'(tst_result);
        tests_answered++;
      end
      if (copy_done) begin
        if (!copy_running || copy_seen) lt_fail("copy done with no copy outstanding");
        copy_seen = 1'b1;
      end

      // A lane holds its readies low from the cycle after a test starts
      // until its answer, so that is the longest an operation can wait.
      for (int s = 0; s < 5; s++) begin
        if (lane_busy[s]) begin
          busy_run[s]++;
          if (busy_run[s] == TEST_LIMIT + 1) begin
            lt_fail($sformatf("slot %0d kept its test running past %0d cycles", s, TEST_LIMIT));
          end
        end else begin
          if (busy_run[s] > longest_busy) longest_busy = busy_run[s];
          busy_run[s] = 0;
        end
      end
      if (((alu_valid && !alu_ready) || (mac_valid && !mac_ready)) && (lane_busy != 5'd0)) begin
        wait_run++;
        if (wait_run > longest_wait) longest_wait = wait_run;
      end else begin
        wait_run = 0;
      end
      stall[0] += int'(alu_valid && !alu_ready);
      stall[1] += int'(mac_valid && !mac_ready);
      stall[2] += int'(xl_valid && !xl_ready);
      stall[3] += int'(ls_rd_valid && !ls_rd_ready);
      stall[4] += int'(ls_wr_valid && !ls_wr_ready);
      bank_asked += $countones(u_dut.g_lane[0].u_lane.rreq);
      bank_waited += $countones(u_dut.g_lane[0].u_lane.rreq & ~u_dut.g_lane[0].u_lane.rgnt);
      if (trace && in_perf) begin
        $display("%0d: mac valid %b ready %b done %b", cycle, mac_valid, mac_ready, mac_done);
      end
      if (vxsat !== ((alu_done && alu_done_sat) || (mac_done && mac_done_sat))) begin
        lt_fail("vxsat_o differs from the qualified done flags");
      end
      if (ls_rd_data_valid && ls_rd_data_ready) begin
        if (read_addr_q.size() == 0) begin
          lt_fail("read data without a read");
        end else begin
          lt_compare(read_addr_q.pop_front(), ls_rd_data);
        end
      end
    end
    if (!rst_n && (alu_ready || mac_ready || xl_ready || ls_rd_ready || ls_wr_ready || copy_ready)) begin
      lt_fail("a port is ready while rst_ni is low");
    end
    if (cycle > WATCHDOG) begin
      lt_fail("cycle watchdog expired");
      void'(lt_report());
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Program driver
  // ==========================================================================

  // Inputs change at the falling edge, and ready, which never depends on
  // valid, is read there for the transfer at the next rising edge.
  task automatic wait_clear(longint rmask, longint wmask);
    while (!clear_to_issue(rmask, wmask)) @(negedge clk);
  endtask

  task automatic drain();
    while (!all_done() || test_running) @(negedge clk);
  endtask

  // ---------------------------------------------------------------- test bus
  task automatic send_command(int cmd, int word, longint data);
    tst_valid = 1'b1;
    tst_cmd   = cmd[1:0];
    tst_word  = word[2:0];
    tst_data  = data;
    @(negedge clk);
    tst_valid = 1'b0;
  endtask

  // Sends the pattern's words and ARM as nk_lhm does, one command per
  // cycle, and waits for the answer, sending ABORT or resetting the array
  // on the way when the pattern asks for it.
  task automatic run_test();
    bit [511:0] words;
    int index, sent, slot, idle, abort_after, reset_after, stuck, waited;
    index = test_index;
    lt_pattern(index, words, sent, slot, idle, abort_after, reset_after, stuck);
    stuck_push[slot] = stuck != 0;
    tst_slot    = slot[2:0];
    tst_idle    = idle[7:0];
    answer_seen = 1'b0;
    for (int w = 0; w < 8; w++) begin
      if (sent[w]) send_command(TST_WORD, w, words[64*w+:64]);
    end
    send_command(TST_ARM, 0, 0);
    waited = 0;
    while (!answer_seen) begin
      if (reset_after != 0 && waited == reset_after) begin
        do_reset();
        test_running = 1'b0;
        return;
      end
      if (abort_after != 0 && waited == abort_after) begin
        send_command(TST_ABORT, 0, 0);
      end else begin
        @(negedge clk);
      end
      waited++;
    end
    lt_test_answer(index, answer_result);
    stuck_push[slot] = 1'b0;
    test_running = 1'b0;
  endtask

  task automatic do_reset();
    rst_n       = 1'b0;
    alu_valid   = 1'b0;
    mac_valid   = 1'b0;
    xl_valid    = 1'b0;
    ls_rd_valid = 1'b0;
    ls_wr_valid = 1'b0;
    tst_valid   = 1'b0;
    copy_valid  = 1'b0;
    map_req     = 1'b0;
    repeat (3) @(negedge clk);
    flush_scoreboard();
    rst_n = 1'b1;
    // Let the readies settle after the release before the driver reads them.
    #1;
  endtask

  // ---------------------------------------------------------------- lane map requests
  // Four-phase, as nk_lhm drives them. The items that follow a request up to
  // its queued count stand for instructions nk_vseq had accepted before the
  // fence: they are still issued, and the drained answer waits for them.
  // With reset_after set, the array and the sequencer are reset that many
  // cycles after the request instead.

  task automatic map_start(int copy, int from, int to, int map, int queued);
    map_copy     = copy[0];
    map_from     = from[2:0];
    map_to       = to[2:0];
    map_new      = map[11:0];
    map_req      = 1'b1;
    fence_start  = cycle;
    fence_queued = queued;
    fence_open   = 1'b1;
    fence_copy   = copy != 0;
    if (copy != 0) begin
      copy_running = 1'b1;
      copy_seen    = 1'b0;
    end
  endtask

  task automatic map_finish();
    while (!map_ack) @(negedge clk);
    map_req = 1'b0;
    if (fence_copy && !copy_seen) lt_fail("lane map request acknowledged before its copy was done");
    copy_running = 1'b0;
    fence_open   = 1'b0;
    fences++;
    if (cycle - fence_start > longest_fence) longest_fence = cycle - fence_start;
    while (map_ack) @(negedge clk);
  endtask

  // Counts an issued item against the open request and finishes the
  // request after the last one it covers.
  task automatic fence_issued();
    if (fence_open && fence_queued != 0) begin
      fence_queued--;
      if (fence_queued == 0) map_finish();
    end
  endtask

  task automatic map_reset(int reset_after, int index);
    repeat (reset_after) @(negedge clk);
    lt_flush(index);
    do_reset();
    copy_running = 1'b0;
    fence_open   = 1'b0;
  endtask

  task automatic run(string name);
    int kind, addr, map, index, copy_start;
    bit [159:0] uop;
    bit [255:0] data;
    bit [ 31:0] be;
    longint rmask, wmask;

    do_reset();
    if (lt_start(name) == 0) return;
    forever begin
      index = lt_next(kind, uop, data, be, addr, rmask, wmask, map);
      case (kind)
        IT_END: begin
          drain();
          return;
        end
        IT_LSW: begin
          wait_clear(rmask, wmask);
          ls_wr_valid = 1'b1;
          ls_wr_addr  = addr[5:0];
          ls_wr_data  = data;
          ls_wr_be    = be;
          while (!ls_wr_ready) @(negedge clk);
          hold(3, rmask, wmask);
          @(negedge clk);
          ls_wr_valid = 1'b0;
          fence_issued();
        end
        IT_ALU, IT_MAC: begin
          wait_clear(rmask, wmask);
          if (kind == IT_ALU) begin
            alu_valid = 1'b1;
            alu_uop   = {2'b00, uop[127:0]};
            while (!alu_ready) @(negedge clk);
            hold(0, rmask, wmask);
          end else begin
            mac_valid = 1'b1;
            mac_uop   = {2'b00, uop[127:0]};
            while (!mac_ready) @(negedge clk);
            hold(1, rmask, wmask);
            if (in_perf) perf_uops++;
          end
          @(negedge clk);
          alu_valid = 1'b0;
          mac_valid = 1'b0;
          fence_issued();
        end
        IT_XL: begin
          wait_clear(rmask, wmask);
          xl_valid = 1'b1;
          xl_uop   = {1'b0, uop[135:0]};
          while (!xl_ready) @(negedge clk);
          hold(2, rmask, wmask);
          @(negedge clk);
          xl_valid = 1'b0;
          fence_issued();
        end
        IT_CHECK: begin
          drain();
          for (int w = 0; w < 64; w++) begin
            ls_rd_valid = 1'b1;
            ls_rd_addr  = w[5:0];
            while (!ls_rd_ready) @(negedge clk);
            read_addr_q.push_back(w);
            @(negedge clk);
            ls_rd_valid = 1'b0;
          end
          while (read_addr_q.size() != 0) @(negedge clk);
        end
        IT_MAP: begin
          drain();
          map_start(0, 0, 0, map, 0);
          map_finish();
        end
        IT_RESET: begin
          lt_flush(index);
          do_reset();
        end
        IT_PERF_BEGIN: begin
          drain();
          in_perf    = 1'b1;
          perf_uops  = 0;
          perf_start = cycle;
        end
        IT_PERF_END: begin
          lt_perf(cycle - perf_start, perf_uops);
          in_perf = 1'b0;
        end
        IT_TEST: begin
          bit [511:0] words;
          int sent, slot, idle, abort_after, reset_after, stuck;
          while (test_running) @(negedge clk);
          lt_pattern(addr, words, sent, slot, idle, abort_after, reset_after, stuck);
          test_index = addr;
          if (reset_after != 0) begin
            // Nothing else is in flight when the reset comes.
            drain();
            test_running = 1'b1;
            run_test();
          end else begin
            test_running = 1'b1;
            fork
              run_test();
            join_none
          end
        end
        IT_COPY: begin
          drain();
          while (lane_idle != 5'b11111) @(negedge clk);
          copy_from    = addr[2:0];
          copy_to      = addr[5:3];
          copy_valid   = 1'b1;
          copy_running = 1'b1;
          copy_seen    = 1'b0;
          while (!copy_ready) @(negedge clk);
          copy_start = cycle;
          @(negedge clk);
          copy_valid = 1'b0;
          while (!copy_seen) @(negedge clk);
          copy_running = 1'b0;
          if (cycle - copy_start > longest_copy) longest_copy = cycle - copy_start;
        end
        IT_TEST_CLOCK: begin
          test_half = addr;
        end
        IT_WAIT: begin
          repeat (addr) @(negedge clk);
        end
        IT_BUSY: begin
          // The next item may change addr before the pulse ends, and pulses
          // may overlap.
          fork
            automatic int busy_delay = addr & 32'hffff;
            automatic int busy_length = addr >> 16;
            begin
              repeat (busy_delay) @(negedge clk);
              busy_pulses++;
              vec_busy = 1'b1;
              repeat (busy_length) @(negedge clk);
              busy_pulses--;
              vec_busy = busy_pulses != 0;
            end
          join_none
        end
        IT_FENCE: begin
          map_start((addr >> 6) & 1, addr & 7, (addr >> 3) & 7, map, addr >> 16);
          if ((addr >> 8) & 8'hff) begin
            map_reset((addr >> 8) & 8'hff, index);
          end else if ((addr >> 16) == 0) begin
            map_finish();
          end
        end
        default: lt_fail($sformatf("unknown item kind %0d", kind));
      endcase
    end
  endtask

  // ---------------------------------------------------------------- test list
  initial begin
    static
    string
    names[$] = '{
        "lane_alu",
        "lane_alu_wide",
        "lane_mask",
        "lane_reduction",
        "lane_div",
        "lane_mac",
        "lane_mixed",
        "lane_xlane",
        "lane_ls_merge",
        "lane_spare",
        "lane_reset",
        "lane_wmacc_rate",
        "lane_lhm_idle",
        "lane_lhm_traffic",
        "lane_lhm_sew64",
        "lane_lhm_sat",
        "lane_lhm_reset",
        "lane_copy",
        "lane_fence",
        "lane_lhm_image",
        "lane_lhm_yield",
        "lane_lhm_position",
        "lane_lhm_stuck_push"
    };
    string only;
    trace = $test$plusargs("trace");
    if ($value$plusargs("test=%s", only)) begin
      names = '{only};
    end
    @(negedge clk);
    foreach (names[i]) begin
      run(names[i]);
      if (names[i] == "lane_lhm_yield" && yields == 0) begin
        lt_fail("no lane test yielded to vector work");
      end
    end
    $display(
        "shortest accept-to-done latency in cycles: ALU %0d, MAC %0d, cross-lane %0d, VRF write %0d",
        min_latency[0], min_latency[1], min_latency[2], min_latency[3]);
    $display(
        "cycles with valid and no ready: ALU %0d, MAC %0d, cross-lane %0d, VRF read %0d, VRF write %0d",
        stall[0], stall[1], stall[2], stall[3], stall[4]);
    $display(
        "lane 0 VRF read requests: %0d cycles asked, %0d cycles kept waiting by a bank conflict",
        bank_asked, bank_waited);
    $display(
        "lane tests: %0d answers, longest test %0d cycles, longest wait of an operation on a test %0d cycles",
        tests_answered, longest_busy, longest_wait);
    $display("lane tests that yielded to vector work: %0d", yields);
    $display("slice copy: longest %0d cycles from accept to done", longest_copy);
    $display("lane map requests: %0d, longest %0d cycles from request to acknowledge", fences,
             longest_fence);
    $display("all lane tests: %0d cycles", cycle);
    if (lt_report() != 0) begin
      $fatal(1, "lane tests failed");
    end
    $finish;
  end

endmodule
