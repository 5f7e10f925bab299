// ============================================================================
// nk_lhm_tb.sv : nk_lhm testbench with tile, clock, sensor and mesh models
// ============================================================================

module nk_lhm_tb;

  import nk_lhm_ref_pkg::*;

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"
  `include "nk_lhm.vh"

  localparam int WATCHDOG = 400000;
  localparam int REG_TIMEOUT = 3000;
  localparam int SAFETY = 2;

  // Seeds of the environment's delays, one per model, and of the generated
  // patterns
  localparam int unsigned SEED_CLOCK = 32'h4c48_4d01;
  localparam int unsigned SEED_SENSOR = 32'h4c48_4d02;
  localparam int unsigned SEED_LANES = 32'h4c48_4d03;
  localparam int unsigned SEED_MAPS = 32'h4c48_4d04;
  localparam int unsigned SEED_MESH = 32'h4c48_4d05;
  localparam int unsigned SEED_PATTERNS = 32'h5041_5401;
  localparam int unsigned SEED_RELOAD = 32'h5041_5402;

  // Memory the safety partition may write: tile 5 and the first MiB of DRAM
  localparam logic [39:0] TILE5_BASE = 40'h00_100a_0000;
  localparam logic [39:0] TILE9_BASE = 40'h00_1012_0000;
  localparam logic [39:0] DRAM_RING = 40'h00_8000_1000;

  // ==========================================================================
  // Design and environment
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic                reg_valid = 1'b0;
  logic                reg_write = 1'b0;
  logic [        15:0] reg_addr = '0;
  logic [        31:0] reg_wdata = '0;
  logic [         3:0] reg_wstrb = '0;
  logic                reg_ready;
  logic [        31:0] reg_rdata;
  logic                reg_err;
  logic [NK_CFG_W-1:0] cfg = '0;
  logic [        63:0] mtime = 64'h0000_0100_0000_0000;
  logic                hold = 1'b0;
  logic                held;
  logic [         4:0] irq_set;
  logic [        31:0] hist_rdptr;
  logic [        31:0] hist_wrptr;
  logic                in_flit_valid = 1'b0;
  logic [       142:0] in_flit = '0;
  logic                in_credit_valid;
  logic [         1:0] in_credit_vc;
  logic                out_flit_valid;
  logic [       142:0] out_flit;
  logic                out_credit_valid = 1'b0;
  logic [         1:0] out_credit_vc = '0;
  logic                clk_step_req;
  logic [         3:0] clk_step;
  logic                clk_step_ack = 1'b0;
  logic                temp_req;
  logic                temp_valid = 1'b0;
  logic [         7:0] temp_code = '0;
  logic                tst_valid;
  logic [         1:0] tst_cmd;
  logic [         3:0] tst_tile;
  logic [         2:0] tst_slot;
  logic [         2:0] tst_word;
  logic [        63:0] tst_data;
  logic [         7:0] tst_idle;
  logic [        15:0] tst_done = '0;
  logic [        31:0] tst_result = '0;
  logic [        15:0] map_req;
  logic                map_copy;
  logic [         2:0] map_from;
  logic [         2:0] map_to;
  logic [        11:0] map;
  logic [        15:0] map_ack = '0;

  always @(posedge clk) mtime <= mtime + 64'd1;

  nk_lhm dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .reg_valid_i       (reg_valid),
      .reg_write_i       (reg_write),
      .reg_addr_i        (reg_addr),
      .reg_wdata_i       (reg_wdata),
      .reg_wstrb_i       (reg_wstrb),
      .reg_ready_o       (reg_ready),
      .reg_rdata_o       (reg_rdata),
      .reg_err_o         (reg_err),
      .cfg_i             (cfg),
      .mtime_i           (mtime),
      .hold_i            (hold),
      .held_o            (held),
      .irq_set_o         (irq_set),
      .hist_rdptr_i      (hist_rdptr),
      .hist_wrptr_o      (hist_wrptr),
      .in_flit_valid_i   (in_flit_valid),
      .in_flit_i         (in_flit),
      .in_credit_valid_o (in_credit_valid),
      .in_credit_vc_o    (in_credit_vc),
      .out_flit_valid_o  (out_flit_valid),
      .out_flit_o        (out_flit),
      .out_credit_valid_i(out_credit_valid),
      .out_credit_vc_i   (out_credit_vc),
      .clk_step_req_o    (clk_step_req),
      .clk_step_o        (clk_step),
      .clk_step_ack_i    (clk_step_ack),
      .temp_req_o        (temp_req),
      .temp_valid_i      (temp_valid),
      .temp_code_i       (temp_code),
      .tst_valid_o       (tst_valid),
      .tst_cmd_o         (tst_cmd),
      .tst_tile_o        (tst_tile),
      .tst_slot_o        (tst_slot),
      .tst_word_o        (tst_word),
      .tst_data_o        (tst_data),
      .tst_idle_o        (tst_idle),
      .tst_done_i        (tst_done),
      .tst_result_i      (tst_result),
      .map_req_o         (map_req),
      .map_copy_o        (map_copy),
      .map_from_o        (map_from),
      .map_to_o          (map_to),
      .map_o             (map),
      .map_ack_i         (map_ack)
  );

  // ==========================================================================
  // Checking
  // ==========================================================================

  lhm_ref model = new();
  int     checks = 0;
  int     errors = 0;
  int     phase_errors = 0;

  // ---------------------------------------------------------------- random streams
  // Each process draws from its own stream. The processes that one clock
  // edge wakes run in an order that the language leaves open, and the
  // simulator changes that order between builds (with coverage counters,
  // for example), so a shared stream would give each model other delays in
  // each build.
  localparam int RNG_CLOCK = 0;
  localparam int RNG_SENSOR = 1;
  localparam int RNG_LANES = 2;
  localparam int RNG_MAPS = 3;
  localparam int RNG_MESH = 4;
  localparam int RNG_PATTERNS = 5;

  int unsigned rng_state[6] = '{SEED_CLOCK, SEED_SENSOR, SEED_LANES, SEED_MAPS, SEED_MESH, SEED_PATTERNS};

  function automatic int unsigned rnd(int stream);
    int unsigned x = rng_state[stream];
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    rng_state[stream] = x;
    return x;
  endfunction

  function automatic int unsigned rnd_range(int stream, int unsigned low, int unsigned high);
    return low + (rnd(stream) % (high - low + 1));
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      phase_errors++;
      $display("[%0d] FAIL %s", cycle, msg);
    end
  endfunction

  // Invariants watched every cycle count only when they fail
  function automatic void watch(bit ok, string msg);
    if (!ok) check(0, msg);
  endfunction

  // Model findings become failed checks as they appear
  int model_errors = 0;

  always @(posedge clk) begin
    while (model.errors.size() != 0) begin
      model_errors++;
      check(0, $sformatf("model: %s", model.errors.pop_front()));
    end
  end

  task automatic phase_end(string name);
    repeat (2) @(posedge clk);
    check(phase_errors == 0, $sformatf("phase %s", name));
    $display("%s %s", (phase_errors == 0) ? "PASS" : "FAIL", name);
    phase_errors = 0;
  endtask

  // ==========================================================================
  // Clock controller
  // ==========================================================================

  int ck_step = 0;
  int ck_delay_max = 3;
  int ck_count = 0;
  bit ck_state = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clk_step_ack <= 1'b0;
      ck_step      <= 0;
      ck_state     <= 0;
      ck_count     <= 0;
    end else if (!ck_state) begin
      if (clk_step_req && !clk_step_ack) begin
        if (ck_count == 0) ck_count <= int'(rnd_range(RNG_CLOCK, 1, ck_delay_max + 1));
        else if (ck_count == 1) begin
          clk_step_ack <= 1'b1;
          ck_step      <= clk_step;
          ck_state     <= 1;
          ck_count     <= 0;
        end else ck_count <= ck_count - 1;
      end
    end else if (!clk_step_req) begin
      if (ck_count == 0) ck_count <= int'(rnd_range(RNG_CLOCK, 1, ck_delay_max + 1));
      else if (ck_count == 1) begin
        clk_step_ack <= 1'b0;
        ck_state     <= 0;
        ck_count     <= 0;
      end else ck_count <= ck_count - 1;
    end
  end

  // ==========================================================================
  // Temperature sensor
  // ==========================================================================

  int temp_next = 40;
  int temp_last = 0;
  int temp_wait = 0;
  bit temp_served = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      temp_valid  <= 1'b0;
      temp_served <= 0;
      temp_wait   <= 0;
    end else begin
      temp_valid <= 1'b0;
      if (!temp_req) begin
        temp_served <= 0;
      end else if (!temp_served) begin
        if (temp_wait == 0) temp_wait <= int'(rnd_range(RNG_SENSOR, 1, 8));
        else if (temp_wait == 1) begin
          temp_valid  <= 1'b1;
          temp_code   <= 8'(temp_next);
          temp_last   <= temp_next;
          temp_next   <= (temp_next >= 120) ? 40 : temp_next + 3;
          temp_served <= 1;
          temp_wait   <= 0;
        end else temp_wait <= temp_wait - 1;
      end
    end
  end

  // ==========================================================================
  // Tiles and lanes
  // ==========================================================================

  // One test is armed at a time in the whole cluster, so the lanes share
  // one responder.
  bit wear_all[LANES];
  bit wear_fast[LANES];
  bit never_idle[LANES];
  int busy_after_fail[LANES];
  int busy_left[LANES];
  bit ln_armed = 0;
  bit ln_started = 0;
  int ln_count = 0;
  int ln_tile = 0;
  int ln_slot = 0;
  int ln_step = 0;
  int ln_abort_wait = 0;
  int answers = 0;
  int test_max = 20;

  function automatic bit lane_fails(int tile, int slot, int step);
    int lane = lane_of(tile, slot);
    return wear_all[lane] || (wear_fast[lane] && step >= 2);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tst_done      <= '0;
      ln_armed      <= 0;
      ln_started    <= 0;
      ln_abort_wait <= 0;
    end else begin
      tst_done <= '0;
      if (tst_valid && tst_cmd == NK_TST_ARM) begin
        ln_armed   <= 1;
        ln_started <= 0;
        ln_tile    <= int'(tst_tile);
        ln_slot    <= int'(tst_slot);
        ln_step    <= ck_step;
        ln_count   <= int'(rnd_range(RNG_LANES, 1, 6));
      end else if (tst_valid && tst_cmd == NK_TST_ABORT) begin
        if (ln_armed && !ln_started) ln_abort_wait <= int'(rnd_range(RNG_LANES, 1, 3));
      end else if (ln_abort_wait != 0) begin
        if (ln_abort_wait == 1) begin
          tst_done[ln_tile]        <= 1'b1;
          tst_result[2*ln_tile+:2] <= NK_TST_ABORTED;
          ln_armed                 <= 0;
          if (busy_left[lane_of(ln_tile, ln_slot)] != 0)
            busy_left[lane_of(ln_tile, ln_slot)] <= busy_left[lane_of(ln_tile, ln_slot)] - 1;
          answers                  <= answers + 1;
        end
        ln_abort_wait <= ln_abort_wait - 1;
      end else if (ln_armed && !ln_started) begin
        if (!never_idle[lane_of(ln_tile, ln_slot)] && busy_left[lane_of(ln_tile, ln_slot)] == 0) begin
          if (ln_count <= 1) begin
            ln_started <= 1;
            ln_count   <= int'(rnd_range(RNG_LANES, 4, test_max));
          end else ln_count <= ln_count - 1;
        end
      end else if (ln_armed && ln_started) begin
        if (ln_count <= 1) begin
          tst_done[ln_tile] <= 1'b1;
          tst_result[2*ln_tile+:2] <= lane_fails(
              ln_tile, ln_slot, ln_step
          ) ? NK_TST_FAIL : NK_TST_PASS;
          // The lane turns busy after its first fail, for that many ARMs
          if (lane_fails(ln_tile, ln_slot, ln_step) && busy_after_fail[lane_of(ln_tile, ln_slot)] != 0) begin
            busy_left[lane_of(ln_tile, ln_slot)]       <= busy_after_fail[lane_of(ln_tile, ln_slot)];
            busy_after_fail[lane_of(ln_tile, ln_slot)] <= 0;
          end
          ln_armed <= 0;
          answers <= answers + 1;
        end else ln_count <= ln_count - 1;
      end
    end
  end

  // ---------------------------------------------------------------- map requests
  bit [15:0] mp_state = '0;
  int        mp_count         [16];
  int        tile_map         [16];
  int        map_requests = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_ack  <= '0;
      mp_state <= '0;
      for (int t = 0; t < 16; t++) begin
        mp_count[t] <= 0;
        tile_map[t] <= 12'h688;
      end
    end else begin
      for (int t = 0; t < 16; t++) begin
        if (!mp_state[t]) begin
          if (map_req[t] && !map_ack[t]) begin
            if (mp_count[t] == 0) mp_count[t] <= int'(rnd_range(RNG_MAPS, 2, 40));
            else if (mp_count[t] == 1) begin
              map_ack[t]  <= 1'b1;
              mp_state[t] <= 1'b1;
              tile_map[t] <= int'(map);
              mp_count[t] <= 0;
            end else mp_count[t] <= mp_count[t] - 1;
          end
        end else if (!map_req[t]) begin
          if (mp_count[t] == 0) mp_count[t] <= int'(rnd_range(RNG_MAPS, 1, 4));
          else if (mp_count[t] == 1) begin
            map_ack[t]  <= 1'b0;
            mp_state[t] <= 1'b0;
            mp_count[t] <= 0;
          end else mp_count[t] <= mp_count[t] - 1;
        end
      end
    end
  end

  // ==========================================================================
  // Mesh
  // ==========================================================================

  typedef struct {
    logic [142:0] flit;
    int           due;
  } timed_flit_t;

  typedef struct {
    logic [39:0] lo;
    logic [39:0] hi;
  } window_t;

  logic        [127:0] mem                [logic [39:0]];
  window_t             windows            [$];
  logic        [142:0] rtr_buf            [2]            [$];
  timed_flit_t         rsp_q              [$];
  int                  tx_credit          [2];
  int                  rx_credit          [4];
  bit                  pk_open            [2];
  logic        [127:0] pk_head            [2];
  logic        [142:0] pk_head_flit       [2];
  int                  drain_percent = 70;
  int                  rsp_delay_max = 30;
  int                  writes_ok = 0;
  int                  writes_blocked = 0;
  int                  heads_sent = 0;
  int                  acks_given = 0;
  int                  heads_in_hold = 0;
  int                  stray_requests = 0;
  int                  stray_sent = 0;
  int                  mem_writes         [logic [39:0]];

  function automatic bit permitted(logic [39:0] addr);
    foreach (windows[n]) if (addr >= windows[n].lo && addr + 15 <= windows[n].hi) return 1;
    return 0;
  endfunction

  function automatic logic [4:0] home_of(logic [39:0] addr);
    logic [3:0] tile;
    if (addr >= NK_DRAM_BASE) return {2'd1, 3'd0};
    tile = addr[20:17];
    return {tile[3:2], 3'(tile[1:0]) + 3'd1};
  endfunction

  // Packets from nk_lhm: checked and performed at the home
  task automatic take_packet(int vc, logic [142:0] head, logic [142:0] tail);
    logic [ 63:0] hdr = head[63:0];
    logic [ 39:0] addr = hdr[57:18];
    logic [142:0] rsp = '0;
    bit           ok;
    check(
        hdr[3:0] == NK_OP_WRITE && hdr[6:4] == NK_SZ_16 && hdr[8:7] == 2'(SAFETY) && hdr[15:13] == 3'd5 &&
            hdr[17:16] == 2'd1 && hdr[63:58] == 0 && head[127:64] == 64'hffff && addr[3:0] == 0,
        $sformatf("history write header %h", head[127:0]));
    check({head[136:135], head[134:132]} == home_of(addr), $sformatf(
          "history write to %h sent to node %h", addr, {head[136:135], head[134:132]}));
    check(vc == 1, "history write on the safety partition's VC level");
    ok = permitted(addr);
    if (ok) begin
      mem[addr] = tail[127:0];
      mem_writes[addr] = mem_writes.exists(addr) ? mem_writes[addr] + 1 : 1;
      writes_ok++;
    end else writes_blocked++;
    rsp[NK_H_OP_LSB+:4]     = NK_RSP_ACK;
    rsp[NK_H_SIZE_LSB+:3]   = NK_SZ_16;
    rsp[NK_H_PART_LSB+:2]   = 2'(SAFETY);
    rsp[NK_H_TAG_LSB+:4]    = hdr[12:9];
    rsp[NK_H_SRCX_LSB+:3]   = home_of(addr) [2:0];
    rsp[NK_H_SRCY_LSB+:2]   = home_of(addr) [4:3];
    rsp[NK_H_STATUS_LSB+:2] = ok ? NK_ST_OK : NK_ST_ACCESS;
    rsp[NK_F_TYPE_LSB+:2]   = NK_FT_SINGLE;
    rsp[NK_F_VNET]          = NK_VNET_RSP;
    rsp[NK_F_VC]            = 1'b1;
    rsp[NK_F_DSTX_LSB+:3]   = 3'd5;
    rsp[NK_F_DSTY_LSB+:2]   = 2'd1;
    rsp_q.push_back('{flit: rsp, due: cycle + int'(rnd_range(RNG_MESH, 2, rsp_delay_max))});
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credit_valid <= 1'b0;
      in_flit_valid    <= 1'b0;
      tx_credit = '{4, 4};
      rx_credit = '{4, 4, 4, 4};
      pk_open   = '{0, 0};
      rtr_buf[0].delete();
      rtr_buf[1].delete();
      rsp_q.delete();
    end else begin

      // Flits from nk_lhm into the router buffer
      if (out_flit_valid) begin
        int vc;
        vc = int'(out_flit[NK_F_VC]);
        watch(out_flit[NK_F_VNET] == NK_VNET_REQ, "nk_lhm sent on the response vnet");
        watch(tx_credit[vc] > 0, "nk_lhm sent without a credit");
        tx_credit[vc]--;
        rtr_buf[vc].push_back(out_flit);
        if (out_flit[NK_F_TYPE_LSB+:2] == NK_FT_HEAD) begin
          heads_sent++;
          if (held) heads_in_hold++;
        end
      end

      // The router drains one flit a cycle at a random rate
      out_credit_valid <= 1'b0;
      if (int'(rnd(RNG_MESH) % 100) < drain_percent) begin
        int           vc;
        logic [142:0] f;
        vc = (rtr_buf[1].size() != 0) ? 1 : 0;
        if (rtr_buf[vc].size() != 0) begin
          f = rtr_buf[vc].pop_front();
          out_credit_valid <= 1'b1;
          out_credit_vc    <= {1'b0, 1'(vc)};
          tx_credit[vc]++;
          if (f[NK_F_TYPE_LSB+:2] == NK_FT_HEAD) begin
            watch(!pk_open[vc], "head flit inside a packet");
            pk_open[vc] = 1;
            pk_head_flit[vc] = f;
          end else begin
            watch(pk_open[vc] && f[NK_F_TYPE_LSB+:2] == NK_FT_TAIL,
                  "history write is not head and tail");
            pk_open[vc] = 0;
            take_packet(vc, pk_head_flit[vc], f);
          end
        end
      end

      // Responses and stray flits into nk_lhm, within its credits
      in_flit_valid <= 1'b0;
      if (in_credit_valid) begin
        rx_credit[in_credit_vc]++;
        watch(rx_credit[in_credit_vc] <= 4, "nk_lhm returned a credit it did not owe");
      end
      if (stray_requests > stray_sent && rx_credit[0] > 0) begin
        logic [142:0] f;
        f                   = '0;
        f[NK_F_TYPE_LSB+:2] = NK_FT_SINGLE;
        f[NK_F_VNET]        = NK_VNET_REQ;
        rx_credit[0]--;
        stray_sent++;
        in_flit_valid <= 1'b1;
        in_flit       <= f;
      end else begin
        foreach (rsp_q[n]) begin
          if (rsp_q[n].due <= cycle && rx_credit[{1'b1, rsp_q[n].flit[NK_F_VC]}] > 0) begin
            rx_credit[{1'b1, rsp_q[n].flit[NK_F_VC]}]--;
            in_flit_valid <= 1'b1;
            in_flit       <= rsp_q[n].flit;
            acks_given++;
            rsp_q.delete(n);
            break;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Monitor: events of the previous cycle, in order, to the model
  // ==========================================================================

  bit       temp_req_d = 0;
  bit       end_pending = 0;
  bit [4:0] irq_seen = '0;
  int       hist_irqs = 0;
  int       ut_irqs = 0;
  int       fenced_irqs = 0;
  int       visits_seen = 0;
  int       ring_size = 0;
  int       wrptr_seen = 0;
  int       ring_epoch = 0;
  int       wrptr_epoch = 0;
  int       aborts_per_arm = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      temp_req_d  <= 0;
      end_pending <= 0;
      wrptr_seen  <= 0;
    end else begin
      // TEST_EN follows the register bus, where a write takes effect in the
      // cycle of reg_ready, so that it never changes in the time step in
      // which this block reads it.
      if (reg_valid && reg_ready && reg_write && reg_addr == NK_LR_CTRL && reg_wstrb[0] && !reg_err) begin
        model.test_en = reg_wdata[NK_LCTRL_TEST_EN];
        model.ut_ie   = reg_wdata[NK_LCTRL_UT_IE];
      end
      if (model.test_en) begin
        model.ecyc++;
        model.off_cycles = 0;
      end else if (model.off_cycles <= START_LAG) begin
        model.off_cycles++;
      end

      // Visit end, then visit start
      if (end_pending && ck_step == 0 && !clk_step_req && !clk_step_ack) begin
        model.visit_end(model.ecyc);
        end_pending <= 0;
      end
      temp_req_d <= temp_req;
      if (temp_req && !temp_req_d) begin
        model.visit_start();
        visits_seen++;
      end

      // Test bus
      if (tst_valid) begin
        if (tst_cmd == NK_TST_WORD) begin
          model.on_word(int'(tst_tile), int'(tst_slot), int'(tst_word), tst_data);
        end else if (tst_cmd == NK_TST_ARM) begin
          model.on_arm(int'(tst_tile), int'(tst_slot), ck_step, !clk_step_req && !clk_step_ack,
                       temp_last);
          aborts_per_arm <= 0;
        end else begin
          check(tst_cmd == NK_TST_ABORT && aborts_per_arm == 0,
                "ABORT command, at most one per ARM");
          aborts_per_arm <= aborts_per_arm + 1;
        end
      end
      watch($countones(tst_done) <= 1, "answers from two tiles at once");
      for (int t = 0; t < 16; t++) begin
        if (tst_done[t]) begin
          if (model.on_answer(int'(tst_result[2*t+:2]), mtime, ck_step)) end_pending <= 1;
        end
      end

      // Map requests, checked as they rise
      for (int t = 0; t < 16; t++) begin
        if (map_req[t] && !map_ack[t] && mp_count[t] == 0 && !mp_state[t]) begin
          if (model.exp_map.size() == 0) begin
            check(0, $sformatf("unexpected map request to tile %0d", t));
          end else begin
            map_req_t r;
            r = model.exp_map.pop_front();
            check(
                r.copy == map_copy && (!r.copy || (r.from == int'(map_from) && r.to == int'(map_to))) &&
                    r.map == int'(map),
                $sformatf(
                "map request to tile %0d copy %0d %0d to %0d map %h, expected copy %0d %0d to %0d map %h",
                t,
                map_copy,
                map_from,
                map_to,
                map,
                r.copy,
                r.from,
                r.to,
                r.map
                ));
          end
          map_requests++;
        end
      end

      // Interrupt pulses other than HIST, in the model's order
      for (int b = 0; b < 4; b++) begin
        if (irq_set[b] && b != NK_LHM_IRQ_HIST) begin
          if (model.exp_irq.size() == 0 || model.exp_irq[0] != b) begin
            check(0, $sformatf("interrupt pulse %0d not expected", b));
          end else void'(model.exp_irq.pop_front());
          irq_seen[b] <= 1'b1;
          if (b == NK_LHM_IRQ_FENCED) fenced_irqs++;
        end
      end
      if (irq_set[NK_LHM_IRQ_HIST]) hist_irqs++;
      if (irq_set[NK_LHM_IRQ_UNTESTED]) ut_irqs++;

      // Entries that left the table
      if (wrptr_epoch != ring_epoch) begin
        wrptr_epoch <= ring_epoch;
        wrptr_seen  <= 0;
      end else if (ring_size != 0 && int'(hist_wrptr) != wrptr_seen) begin
        model.acked += (int'(hist_wrptr) - wrptr_seen + ring_size) % ring_size;
        wrptr_seen <= int'(hist_wrptr);
      end

      // held only with nothing outstanding
      if (held)
        watch(heads_sent == acks_given && rsp_q.size() == 0,
              "held with a history write outstanding");
    end
  end

  // ---------------------------------------------------------------- ring reader
  bit          consumer_on = 0;
  int          consumer_gap = 4;
  logic [39:0] ring_base = '0;
  int          ring_read = 0;
  int          rdptr_epoch = -1;
  int          mem_reads        [logic [39:0]];

  always @(posedge clk) begin
    if (rdptr_epoch != ring_epoch) begin
      rdptr_epoch <= ring_epoch;
      hist_rdptr  <= 0;
    end else if (rst_n && consumer_on && ring_size != 0 && (cycle % consumer_gap) == 0) begin
      if (hist_rdptr != hist_wrptr) begin
        logic [39:0] a;
        int          r;
        a = ring_base + 40'(hist_rdptr) * 16;
        r = mem_reads.exists(a) ? mem_reads[a] : 0;
        if (!mem_writes.exists(a) || mem_writes[a] <= r) begin
          check(0, $sformatf(
                "ring entry %0d at %h was not written since it was last read", hist_rdptr, a));
        end else begin
          model.on_ring_entry(mem[a][63:0], mem[a][127:64]);
        end
        mem_reads[a] = r + 1;
        ring_read++;
        hist_rdptr <= (int'(hist_rdptr) + 1 == ring_size) ? 0 : hist_rdptr + 1;
      end
    end
  end

  // ==========================================================================
  // Configuration port
  // ==========================================================================

  task automatic reg_access(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [31:0] rdata, output bit err);
    int waited = 0;
    reg_valid <= 1'b1;
    reg_write <= write;
    reg_addr  <= addr;
    reg_wdata <= data;
    reg_wstrb <= strb;
    @(posedge clk);
    while (!reg_ready) begin
      waited++;
      if (waited > REG_TIMEOUT) begin
        check(0, $sformatf("register access %h not answered", addr));
        break;
      end
      @(posedge clk);
    end
    rdata = reg_rdata;
    err   = reg_err;
    reg_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data);
    logic [31:0] d;
    bit          e;
    reg_access(1, addr, data, 4'hf, d, e);
    check(!e, $sformatf("write %h = %h answered SLVERR", addr, data));
  endtask

  task automatic wr_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    logic [31:0] d;
    bit          e;
    reg_access(1, addr, data, strb, d, e);
    check(e, $sformatf("write %h = %h strobes %b not refused", addr, data, strb));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data);
    bit e;
    reg_access(0, addr, 0, 4'h0, data, e);
    check(!e, $sformatf("read %h answered SLVERR", addr));
  endtask

  task automatic expect_rd(logic [15:0] addr, logic [31:0] value);
    logic [31:0] d;
    rd(addr, d);
    check(d == value, $sformatf("read %h = %h, expected %h", addr, d, value));
  endtask

  // ---------------------------------------------------------------- register helpers
  task automatic set_test(bit on);
    wr(NK_LR_CTRL, {31'd0, on});
  endtask

  task automatic set_tick(int value);
    wr(NK_LR_TICK, value);
    model.tick_cycles = value + 1;
  endtask

  task automatic set_interval(int low, int high);
    wr(NK_LR_INTERVAL, (high << 8) | low);
    model.set_interval(low, high);
  endtask

  task automatic set_depth(int low, int high);
    wr(NK_LR_DEPTH, (high << 8) | low);
    model.set_depth(low, high);
  endtask

  task automatic set_clean(int rounds);
    wr(NK_LR_CLEAN, rounds);
    model.clean_rounds = rounds;
  endtask

  task automatic set_steps(int list[$]);
    logic [31:0] v = 0;
    foreach (list[n]) v[4*n+:4] = 4'(list[n]);
    v[17:16] = 2'(list.size() - 1);
    wr(NK_LR_STEPS, v);
    model.set_steps(list);
  endtask

  task automatic set_tile_en(logic [15:0] value);
    wr(NK_LR_TILE_EN, {16'd0, value});
    model.set_tile_en(value);
  endtask

  task automatic set_pat_count(int count);
    wr(NK_LR_PAT_COUNT, count);
    model.set_pat_count(count);
  endtask

  // Waits until no visit runs and the last one has been recorded
  task automatic wait_quiet();
    logic [31:0] s;
    int          n = 0;
    do begin
      repeat (4) @(posedge clk);
      rd(NK_LR_STATUS, s);
      n++;
    end while ((s[0] || model.in_visit || end_pending) && n < 2000);
    check(n < 2000, "visits did not stop");
  endtask

  // Test stopped, table drained into the ring, and the ring read
  task automatic wait_drained();
    logic [31:0] s;
    int          n = 0;
    do begin
      repeat (8) @(posedge clk);
      rd(NK_LR_HIST_STATUS, s);
      n++;
    end while ((s[8:0] != 0 || hist_rdptr != hist_wrptr || model.expected.size() != 0) && n < 4000);
    check(n < 4000, $sformatf(
          "history not drained: %0d in the table, %0d expected", s[8:0], model.expected.size()));
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ---------------------------------------------------------------- patterns
  // UNIT and OP of an operation that nk_vseq issues at every element width
  // with part 0, from a random draw
  function automatic logic [7:0] any_width_op(int unsigned draw);
    static byte unsigned mac_ops[] = '{0, 4, 5, 6, 7};
    byte unsigned alu_ops[$];
    for (int op = 0; op <= 27; op++) alu_ops.push_back(8'(op));
    for (int op = 44; op <= 53; op++) alu_ops.push_back(8'(op));
    for (int op = 64; op <= 71; op++) alu_ops.push_back(8'(op));
    for (int op = 80; op <= 87; op++) alu_ops.push_back(8'(op));
    if (draw[7]) return 8'h80 | mac_ops[(draw >> 8) % mac_ops.size()];
    return alu_ops[(draw >> 8) % alu_ops.size()];
  endfunction

  // Rewrites UNIT, OP, SEW and PART of one pattern of the loaded image,
  // keeping its length, index and count
  task automatic replace_op(int index, logic [7:0] unit_op, logic [1:0] sew, logic [2:0] part);
    int addr = 0;
    longint unsigned ctrl;
    for (int p = 0; p < index; p++) addr += model.pattern_length(model.repo[addr]);
    ctrl = model.repo[addr];
    ctrl[7:0] = unit_op;
    ctrl[9:8] = sew;
    ctrl[20:18] = part;
    model.repo[addr] = ctrl;
    wr(NK_LR_REPO + 16'(8 * addr), ctrl[31:0]);
    wr(NK_LR_REPO + 16'(8 * addr) + 16'd4, ctrl[63:32]);
  endtask

  task automatic load_patterns(int count, int unsigned seed, output int words);
    int addr = 0;
    rng_state[RNG_PATTERNS] = seed;
    for (int p = 0; p < count; p++) begin
      int unsigned     draw[9];
      longint unsigned ctrl;
      int              len;

      // Drawn one per statement, because the operands of a concatenation
      // have no defined order of evaluation
      foreach (draw[n]) draw[n] = rnd(RNG_PATTERNS);
      ctrl = {
        16'(draw[0] & ((draw[1] & 1) ? 32'hffff : 32'h0)), 8'(count), 8'(p), 8'(draw[2]), 2'd0, 1'(draw[3]), 3'd0,
        1'(draw[4]), 1'(draw[5]), 4'(draw[6]), 4'(draw[7]), 8'(any_width_op(draw[8]))
      };
      len = model.pattern_length(ctrl);
      for (int w = 0; w < len; w++) begin
        longint unsigned word = ctrl;
        if (w != 0) begin
          word[63:32] = rnd(RNG_PATTERNS);
          word[31:0]  = rnd(RNG_PATTERNS);
        end
        model.repo[addr+w] = word;
        wr(NK_LR_REPO + 16'(8 * (addr + w)), word[31:0]);
        wr(NK_LR_REPO + 16'(8 * (addr + w)) + 16'd4, word[63:32]);
      end
      addr += len;
    end
    words = addr;
  endtask

  // The monitor stops counting committed entries while the ring moves.
  task automatic set_ring(logic [39:0] base, int size);
    ring_size <= 0;
    wr(NK_LR_HIST_BASE_LO, base[31:0]);
    wr(NK_LR_HIST_BASE_HI, {24'd0, base[39:32]});
    wr(NK_LR_HIST_SIZE, size);
    wr(NK_LR_HIST_WRPTR, 0);
    ring_base  <= base;
    ring_epoch <= ring_epoch + 1;
    repeat (2) @(posedge clk);
    ring_size <= size;
  endtask

  function automatic int lane_info(int tile, int slot);
    int lane = lane_of(tile, slot);
    return model.rec_k[lane] | (model.rec_d[lane] << 8) | (model.rec_clean[lane] << 12) |
           (model.rec_pidx[lane] << 16) | (model.rec_skip[lane] << 24);
  endfunction

  task automatic check_records(int tiles);
    logic [31:0] d;
    for (int t = 0; t < 16; t++) begin
      if (tiles[t]) begin
        for (int s = 0; s < SLOTS; s++) begin
          rd(NK_LR_LANE_INFO + 16'(32 * t + 4 * s), d);
          check(d == lane_info(t, s), $sformatf(
                "LANE_INFO %0d.%0d = %h, expected %h", t, s, d, lane_info(t, s)));
        end
      end
    end
  endtask

  task automatic wait_irq(int bit_index, int limit);
    int n = 0;
    while (!irq_seen[bit_index] && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(irq_seen[bit_index], $sformatf(
          "interrupt %0d not raised within %0d cycles", bit_index, limit));
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  logic   [31:0] d32;
  bit            e;
  int            loaded;
  int            skips_before_reset = 0;
  int            reports;
  longint        drops_before_reset = 0;

  initial begin
    for (int l = 0; l < LANES; l++) begin
      wear_all[l]   <= 0;
      wear_fast[l]  <= 0;
      never_idle[l] <= 0;
      busy_after_fail[l] = 0;
      busy_left[l] = 0;
    end

    // Safety partition 2 on VC level 1 with a mesh bucket of 1 flit per cycle
    cfg[NK_CFG_SAFETY_LSB+:2]                         <= 2'(SAFETY);
    cfg[SAFETY*NK_CFG_PART_W+NK_CFG_P_VC]             <= 1'b1;
    cfg[SAFETY*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:16]  <= 16'h0100;
    cfg[SAFETY*NK_CFG_PART_W+NK_CFG_P_MBURST_LSB+:16] <= 16'd8;
    cfg[SAFETY*NK_CFG_PART_W+NK_CFG_P_MEN]            <= 1'b1;
    windows.push_back('{lo: TILE5_BASE, hi: TILE5_BASE + 40'h1_ffff});
    windows.push_back('{lo: NK_DRAM_BASE, hi: NK_DRAM_BASE + 40'hf_ffff});

    // ------------------------------------------------------------ reset values
    repeat (5) @(posedge clk);
    rst_n     <= 1'b1;
    reg_valid <= 1'b1;
    reg_write <= 1'b0;
    reg_addr  <= NK_LR_LANE_CFG + 16'd12;
    @(posedge clk);
    while (!reg_ready) @(posedge clk);
    check(reg_rdata == 32'h688 && !reg_err, $sformatf(
          "first-cycle read of LANE_CFG[3] %h", reg_rdata));
    reg_valid <= 1'b0;
    expect_rd(NK_LR_CTRL, 0);
    expect_rd(NK_LR_PAT_COUNT, 0);
    expect_rd(NK_LR_TICK, 32'h3ff);
    expect_rd(NK_LR_INTERVAL, 32'h1004);
    expect_rd(NK_LR_DEPTH, 32'h300);
    expect_rd(NK_LR_CLEAN, 4);
    expect_rd(NK_LR_IDLE, 16);
    expect_rd(NK_LR_TIMEOUT, 32'h400);
    expect_rd(NK_LR_TILE_EN, 32'hffff);
    expect_rd(NK_LR_HIST_STATUS, 0);
    expect_rd(NK_LR_HIST_SIZE, 0);
    expect_rd(NK_LR_UNTESTED, 4);
    expect_rd(NK_LR_REPO_STATUS, 0);
    for (int r = 0; r < 4; r++) expect_rd(NK_LR_UT_LANES + 16'(4 * r), 0);
    reg_access(0, 16'h80fc, 0, 0, d32, e);
    check(e && d32 == 0, "hole in the nk_lhm range answers SLVERR");
    reg_access(0, NK_LR_LANE_INFO + 16'd20, 0, 0, d32, e);
    check(e, "LANE_INFO of slot 5 answers SLVERR");
    reg_access(1, NK_LR_STATUS, 32'hffff_ffff, 4'hf, d32, e);
    check(!e, "write of a read-only register answers OKAY");
    expect_rd(NK_LR_LANE_INFO + 16'd32 * 15 + 16'd16, 32'h10);
    expect_rd(NK_LR_STATUS, 0);
    check(tst_idle == 16, "IDLE_CYCLES on tst_idle_o");
    phase_end("reset_values");

    // ------------------------------------------------------------ repository
    load_patterns(12, SEED_PATTERNS, loaded);
    for (int w = 0; w < loaded; w++) begin
      expect_rd(NK_LR_REPO + 16'(8 * w), model.repo[w][31:0]);
      expect_rd(NK_LR_REPO + 16'(8 * w + 4), model.repo[w][63:32]);
    end
    wr_refused(NK_LR_REPO + 16'h4, 32'h1234, 4'h3);
    set_pat_count(12);
    expect_rd(NK_LR_PAT_COUNT, 12);
    run(40);
    expect_rd(NK_LR_REPO_STATUS, 32'h2);
    wr_refused(NK_LR_REPO, 32'h0, 4'hf);
    phase_end("pattern_load");

    // ------------------------------------------------------------ schedule, all lanes clean
    wr(NK_LR_IDLE, 4);
    wr(NK_LR_TIMEOUT, 400);
    set_tick(7);
    set_interval(1, 4);
    set_depth(0, 2);
    set_clean(2);
    set_steps('{0});
    set_tile_en(16'h0003);
    set_ring(TILE5_BASE + 40'h1000, 64);
    consumer_on <= 1;
    wr(NK_LR_HIST_CTRL, 1);
    set_test(1);
    run(12000);
    set_test(0);
    wait_quiet();
    check_records(16'h0003);
    for (int l = 0; l < 10; l++) begin
      check(model.rec_k[l] == 4 && model.rec_d[l] == 0, $sformatf(
            "lane %0d at k %0d d %0d after clean rounds", l, model.rec_k[l], model.rec_d[l]));
    end
    expect_rd(NK_LR_VISITS, model.visits);
    wait_drained();
    check(model.drops == 0, "no pass dropped with the ring drained");
    phase_end("schedule_clean");

    // ------------------------------------------------------------ fast-step fail, slow acknowledges
    ck_delay_max <= 25;
    set_steps('{0, 2, 3});
    set_interval(1, 6);
    set_depth(0, 3);
    wear_fast[lane_of(1, 2)] <= 1;
    set_test(1);
    run(15000);
    set_test(0);
    wait_quiet();
    check_records(16'h0003);
    check(
        model.fails_unconfirmed >= 3 && model.halvings >= 3, $sformatf(
        "%0d fails passed at nominal, %0d intervals halved", model.fails_unconfirmed, model.halvings
        ));
    check(map_requests == 0 && irq_seen == 0, "no fence for a fail that passes at nominal");
    wait_drained();
    phase_end("fast_step_fail");

    // ------------------------------------------------------------ confirmed fail and fence
    ck_delay_max <= 3;
    wear_all[lane_of(0, 1)] <= 1;
    set_test(1);
    wait_irq(NK_LHM_IRQ_FENCED, 30000);
    run(6000);
    set_test(0);
    wait_quiet();
    expect_rd(NK_LR_LANE_CFG, 32'h0002_06a0);
    check(tile_map[0] == 12'h6a0, "tile 0 switched its lane map");
    check_records(16'h0003);
    wait_drained();
    phase_end("confirmed_fail");

    // ------------------------------------------------------------ spare fails, then an active lane
    wear_all[lane_of(1, 4)] <= 1;
    set_test(1);
    wait_irq(NK_LHM_IRQ_SPARE_BAD, 30000);
    wear_all[lane_of(1, 0)] <= 1;
    wait_irq(NK_LHM_IRQ_EXHAUSTED, 30000);
    run(3000);
    set_test(0);
    wait_quiet();
    expect_rd(NK_LR_LANE_CFG + 16'd4, 32'h688 | (1 << 25) | (1 << 26));
    check(map_requests == 1, "no map request for a bad spare or an exhausted tile");
    wait_drained();
    phase_end("spare_bad_exhausted");

    // ------------------------------------------------------------ lane never idle
    wr(NK_LR_TIMEOUT, 50);
    never_idle[lane_of(0, 3)] <= 1;
    set_test(1);
    run(6000);
    set_test(0);
    wait_quiet();
    never_idle[lane_of(0, 3)] <= 0;
    check(model.skips >= 2, $sformatf("%0d visits skipped", model.skips));
    expect_rd(NK_LR_SKIPS, model.skips);
    check_records(16'h0003);
    wait_drained();
    wr(NK_LR_TIMEOUT, 400);
    phase_end("abort_skip");

    // ------------------------------------------------------------ retest aborted, taken at the next idle slot
    wr(NK_LR_TIMEOUT, 50);
    set_tile_en(16'h0007);
    set_steps('{0, 2});
    wear_all[lane_of(2, 1)] <= 1;
    busy_after_fail[lane_of(2, 1)] = 2;
    d32 = fenced_irqs;
    set_test(1);
    for (int n = 0; n < 40000 && fenced_irqs == d32; n++) @(posedge clk);
    check(fenced_irqs == d32 + 1, "FENCED after the pending retest failed");
    run(2000);
    set_test(0);
    wait_quiet();
    check(model.retests_pending >= 2 && model.retest_visits >= 2, $sformatf(
          "%0d retests left pending, %0d retest visits", model.retests_pending, model.retest_visits));
    expect_rd(NK_LR_LANE_CFG + 16'd8, 32'h688 & ~32'h38 | 32'h20 | (1 << 17));
    expect_rd(NK_LR_STATUS, 0);
    check_records(16'h0007);
    wait_drained();
    wr(NK_LR_TIMEOUT, 400);
    phase_end("retest_pending");

    // ------------------------------------------------------------ lane kept busy until reported untested
    // Lanes reported in earlier phases start the phase cleared
    wr(NK_LR_TIMEOUT, 50);
    for (int r = 0; r < 4; r++) wr(NK_LR_UT_LANES + 16'(4 * r), 32'hffff_ffff);
    foreach (model.ut_bits[l]) model.ut_bits[l] = 0;
    reports = model.untested_reports;
    wr(NK_LR_UNTESTED, 2);
    model.ut_visits = 2;
    never_idle[lane_of(0, 2)] <= 1;
    set_test(1);
    run(8000);
    set_test(0);
    wait_quiet();
    check(model.untested_reports == reports + 1, $sformatf(
          "%0d untested reports before the bit was cleared", model.untested_reports - reports));
    check(ut_irqs == 0, $sformatf("%0d UNTESTED pulses with UT_IE clear", ut_irqs));
    expect_rd(NK_LR_UT_LANES, 32'h4);
    expect_rd(NK_LR_STATUS, 0);

    // UT_IE set over a reported lane raises UNTESTED once
    wr(NK_LR_CTRL, 2);
    model.ut_irqs++;
    expect_rd(NK_LR_STATUS, 32'h8);
    check(ut_irqs == model.ut_irqs, $sformatf(
          "%0d UNTESTED pulses after UT_IE was set, model %0d", ut_irqs, model.ut_irqs));
    wr(NK_LR_UT_LANES, 32'h4);
    model.ut_bits[lane_of(0, 2)] = 0;
    expect_rd(NK_LR_STATUS, 0);
    wr(NK_LR_CTRL, 0);

    // With UT_IE set, each report pulses: slot 2 raises UT_IRQ again and
    // slot 3 is reported while it stays set
    never_idle[lane_of(0, 3)] <= 1;
    wr(NK_LR_CTRL, 3);
    run(8000);
    set_test(0);
    wait_quiet();
    check(model.untested_reports == reports + 3, $sformatf(
          "%0d untested reports after one clear", model.untested_reports - reports));
    check(ut_irqs == model.ut_irqs && ut_irqs == 3, $sformatf(
          "%0d UNTESTED pulses, model %0d", ut_irqs, model.ut_irqs));
    expect_rd(NK_LR_UT_LANES, 32'hc);
    never_idle[lane_of(0, 2)] <= 0;
    never_idle[lane_of(0, 3)] <= 0;
    check_records(16'h0007);
    wr(NK_LR_UT_LANES, 32'hffff_ffff);
    model.ut_bits[lane_of(0, 2)] = 0;
    model.ut_bits[lane_of(0, 3)] = 0;
    expect_rd(NK_LR_UT_LANES, 0);
    wr(NK_LR_UNTESTED, 4);
    model.ut_visits = 4;
    wr(NK_LR_TIMEOUT, 400);
    wait_drained();
    phase_end("untested_report");

    // ------------------------------------------------------------ pattern count against the image
    set_pat_count(11);
    run(40);
    expect_rd(NK_LR_REPO_STATUS, 32'h4);
    d32 = model.visits;
    set_test(1);
    run(3000);
    set_test(0);
    expect_rd(NK_LR_VISITS, d32);
    set_pat_count(13);
    run(60);
    rd(NK_LR_REPO_STATUS, d32);
    check(d32[2:0] == 3'b100 && int'(d32[15:8]) == model.repo_bad_index, $sformatf(
          "REPO_STATUS %h for a count above the image, expected a mismatch at pattern %0d", d32,
          model.repo_bad_index));
    set_pat_count(12);
    run(60);
    expect_rd(NK_LR_REPO_STATUS, 32'h2);
    phase_end("repository_check");

    // ------------------------------------------------------------ operations nk_vseq never issues
    // vwredsum at SEW 64, part 2 of a widening reduction, vmulh and vsmul at
    // SEW 64, a divide and an undefined code are refused at the pattern that
    // names them; the same pattern with an issued operation passes.
    begin
      static logic [12:0] refused[$] = '{
          {8'd89, 2'd3, 3'd0}, {8'd88, 2'd1, 3'd2}, {8'h81, 2'd3, 3'd0}, {8'h8f, 2'd3, 3'd0},
          {8'd57, 2'd0, 3'd0}, {8'd60, 2'd2, 3'd0}, {8'd38, 2'd2, 3'd0}, {8'd0, 2'd0, 3'd1}
      };
      static logic [12:0] accepted[$] = '{{8'd89, 2'd2, 3'd1}, {8'd38, 2'd3, 3'd7}, {8'h81, 2'd2, 3'd0}};
      logic [12:0] original;
      int addr = 0;
      for (int p = 0; p < 7; p++) addr += model.pattern_length(model.repo[addr]);
      original = {model.repo[addr][7:0], model.repo[addr][9:8], model.repo[addr][20:18]};
      foreach (refused[i]) begin
        set_pat_count(0);
        replace_op(7, refused[i][12:5], refused[i][4:3], refused[i][2:0]);
        set_pat_count(12);
        run(60);
        rd(NK_LR_REPO_STATUS, d32);
        check(model.repo_refused && model.repo_bad_index == 7, $sformatf(
              "the model accepts unit and op %h at SEW code %0d part %0d", refused[i][12:5],
              refused[i][4:3], refused[i][2:0]));
        check(d32[3:0] == 4'b1100 && d32[15:8] == 8'd7, $sformatf(
              "REPO_STATUS %h for unit and op %h at SEW code %0d part %0d, expected a refusal at pattern 7",
              d32, refused[i][12:5], refused[i][4:3], refused[i][2:0]));
        d32 = model.visits;
        set_test(1);
        run(1500);
        set_test(0);
        expect_rd(NK_LR_VISITS, d32);
      end
      foreach (accepted[i]) begin
        set_pat_count(0);
        replace_op(7, accepted[i][12:5], accepted[i][4:3], accepted[i][2:0]);
        set_pat_count(12);
        run(60);
        expect_rd(NK_LR_REPO_STATUS, 32'h2);
      end
      set_pat_count(0);
      replace_op(7, original[12:5], original[4:3], original[2:0]);
      set_pat_count(12);
      run(60);
      expect_rd(NK_LR_REPO_STATUS, 32'h2);
    end
    phase_end("repository_refusal");

    // ------------------------------------------------------------ ring wrap, DRAM ring
    wr(NK_LR_HIST_CTRL, 0);
    set_ring(TILE5_BASE, 8);
    wr(NK_LR_HIST_CTRL, 1);
    consumer_gap <= 37;
    set_test(1);
    run(8000);
    set_test(0);
    wait_quiet();
    wait_drained();
    check(ring_read > 40, $sformatf("%0d entries read through an 8-entry ring", ring_read));
    wr(NK_LR_HIST_CTRL, 0);
    set_ring(DRAM_RING, 16);
    wr(NK_LR_HIST_CTRL, 1);
    consumer_gap <= 5;
    set_test(1);
    run(3000);
    set_test(0);
    wait_quiet();
    wait_drained();
    phase_end("hist_ring_wrap");

    // ------------------------------------------------------------ bucket burst below a write's cost
    cfg[SAFETY*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:16]  <= 16'h0040;
    cfg[SAFETY*NK_CFG_PART_W+NK_CFG_P_MBURST_LSB+:16] <= 16'd2;
    set_test(1);
    run(3000);
    set_test(0);
    wait_quiet();
    wait_drained();
    cfg[SAFETY*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:16]  <= 16'h0100;
    cfg[SAFETY*NK_CFG_PART_W+NK_CFG_P_MBURST_LSB+:16] <= 16'd8;
    phase_end("hist_small_burst");

    // ------------------------------------------------------------ table full: passes dropped, fails kept
    consumer_on <= 0;
    wr(NK_LR_HIST_CTRL, 0);
    set_ring(TILE5_BASE + 40'h2000, 4);
    wr(NK_LR_HIST_CTRL, 1);
    set_depth(2, 3);
    set_test(1);
    run(30000);
    set_test(0);
    wait_quiet();
    rd(NK_LR_HIST_STATUS, d32);
    check(d32[8:0] >= 254, $sformatf("table holds %0d entries", d32[8:0]));
    check(model.drops >= 3, $sformatf("%0d passes dropped", model.drops));
    expect_rd(NK_LR_HIST_DROP, 32'(model.drops));
    consumer_on  <= 1;
    consumer_gap <= 3;
    wait_drained();
    wr(NK_LR_HIST_DROP, 0);
    expect_rd(NK_LR_HIST_DROP, 0);
    set_depth(0, 3);
    phase_end("hist_overflow");

    // ------------------------------------------------------------ blocked window, then repaired
    wr(NK_LR_HIST_CTRL, 0);
    set_ring(TILE9_BASE, 16);
    wr(NK_LR_HIST_CTRL, 1);
    set_test(1);
    run(3000);
    set_test(0);
    wait_quiet();
    rd(NK_LR_HIST_STATUS, d32);
    check(d32[16] && writes_blocked > 0, $sformatf(
          "drain stopped with ERR, %0d writes blocked", writes_blocked));
    check(hist_wrptr == 0, "no entry left the table through a blocked window");
    wr(NK_LR_HIST_CTRL, 0);
    repeat (200) @(posedge clk);
    set_ring(TILE5_BASE + 40'h4000, 32);
    wr(NK_LR_HIST_STATUS, 32'h0001_0000);
    wr(NK_LR_HIST_CTRL, 1);
    wait_drained();
    phase_end("hist_blocked_window");

    // ------------------------------------------------------------ partition hold
    set_test(1);
    run(500);
    hold <= 1'b1;
    begin : hold_window
      int n = 0;
      int heads_before;
      while (!held && n < 500) begin
        @(posedge clk);
        n++;
      end
      check(held, "held after hold");
      heads_before = heads_in_hold;
      run(600);
      check(heads_in_hold == heads_before, "no history write started while held");
    end
    hold <= 1'b0;
    run(500);
    set_test(0);
    wait_quiet();
    wait_drained();
    phase_end("hold_held");

    // ------------------------------------------------------------ repository reload while testing
    set_test(1);
    run(700);
    set_pat_count(0);
    load_patterns(8, SEED_RELOAD, loaded);
    set_pat_count(8);
    wr_refused(NK_LR_REPO, 32'h0, 4'hf);
    run(6000);
    set_test(0);
    wait_quiet();
    check_records(16'h0003);
    wait_drained();
    phase_end("repo_reload");

    // ------------------------------------------------------------ lane map writes
    begin
      logic [31:0] cfg_before;
      rd(NK_LR_LANE_CFG, cfg_before);
      wr_refused(NK_LR_LANE_CFG, 32'h0002_0688, 4'hf);
      wr_refused(NK_LR_LANE_CFG, 32'h0002_0000, 4'hf);
      wr_refused(NK_LR_LANE_CFG, 32'h0002_06a0 | (1 << 25), 4'hf);
      expect_rd(NK_LR_LANE_CFG, cfg_before);
      check(model.write_lane_cfg(0, 32'h0002_04e0), "model takes the new map");
      wr(NK_LR_LANE_CFG, 32'h0002_04e0);
      expect_rd(NK_LR_LANE_CFG, 32'h0002_04e0);
      check(tile_map[0] == 12'h4e0, "tile 0 has the written map");
      check(model.write_lane_cfg(0, 32'h0002_06a0), "model takes the old map");
      reg_access(1, NK_LR_LANE_CFG, 32'h0000_06a0, 4'h3, d32, e);
      check(!e, "byte write of LANE_CFG[0]");
      expect_rd(NK_LR_LANE_CFG, 32'h0002_06a0);
    end
    phase_end("lane_map_writes");

    // ------------------------------------------------------------ reset in mid-test
    never_idle[lane_of(1, 1)] <= 1;
    wr(NK_LR_TIMEOUT, 2000);
    set_test(1);
    begin
      int n = 0;
      while (!(ln_armed && ln_tile == 1 && ln_slot == 1) && n < 20000) begin
        @(posedge clk);
        n++;
      end
      check(ln_armed, "test armed before the reset");
    end
    @(negedge clk);
    rst_n <= 1'b0;
    skips_before_reset = model.skips;
    drops_before_reset = model.drops;
    model.reset();
    consumer_on <= 0;
    ring_size   <= 0;
    ring_epoch  <= ring_epoch + 1;
    never_idle[lane_of(1, 1)] <= 0;
    repeat (3) @(posedge clk);
    check(
        !clk_step_req && !temp_req && !tst_valid && map_req == 0 && !out_flit_valid && !in_credit_valid &&
            !reg_ready && irq_set == 0 && !held && map == 12'h688,
        "outputs during reset");
    rst_n     <= 1'b1;
    reg_valid <= 1'b1;
    reg_write <= 1'b0;
    reg_addr  <= NK_LR_LANE_CFG;
    @(posedge clk);
    while (!reg_ready) @(posedge clk);
    check(reg_rdata == 32'h688 && !reg_err, $sformatf(
          "first-cycle read after reset: LANE_CFG[0] %h", reg_rdata));
    reg_valid <= 1'b0;
    expect_rd(NK_LR_PAT_COUNT, 0);
    expect_rd(NK_LR_HIST_STATUS, 0);
    phase_end("reset_mid_test");

    // ------------------------------------------------------------ known worn lane restored after reset
    check(model.write_lane_cfg(0, 32'h0002_06a0), "model restores tile 0");
    wr(NK_LR_LANE_CFG, 32'h0002_06a0);
    check(tile_map[0] == 12'h6a0, "tile 0 map restored");
    set_pat_count(8);
    wr(NK_LR_IDLE, 4);
    set_tick(7);
    set_interval(1, 3);
    set_depth(0, 1);
    set_tile_en(16'h0001);
    set_ring(TILE5_BASE, 64);
    consumer_on  <= 1;
    consumer_gap <= 3;
    wr(NK_LR_HIST_CTRL, 1);
    set_test(1);
    run(6000);
    set_test(0);
    wait_quiet();
    wait_drained();
    phase_end("restore_after_reset");

    // ------------------------------------------------------------ stray request flit
    begin
      stray_requests <= stray_requests + 1;
      run(40);
      check(rx_credit[0] == 4 && rx_credit[2] == 4 && rx_credit[3] == 4,
            "stray request flit credited back");
    end
    phase_end("stray_flit");

    $display(
        "visits %0d, answers %0d, skips %0d, fences %0d, map requests %0d, history writes %0d (%0d blocked),",
        visits_seen, answers, skips_before_reset + model.skips, fenced_irqs, map_requests,
        writes_ok, writes_blocked);
    $display(
        "entries read %0d, passes dropped %0d, unconfirmed fails %0d, intervals halved %0d and doubled %0d",
        ring_read, drops_before_reset + model.drops, model.fails_unconfirmed, model.halvings,
        model.doublings);
    $display("nk_lhm: %0d passed, %0d failed", checks - errors + model.compares - model_errors,
             errors);
    if (errors != 0) $fatal(1, "nk_lhm testbench failed");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("nk_lhm: %0d passed, %0d failed", checks - errors + model.compares - model_errors,
               errors + 1);
      $fatal(1, "watchdog expired");
    end
  end

endmodule
