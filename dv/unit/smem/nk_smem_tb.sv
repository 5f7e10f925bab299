// ============================================================================
// nk_smem_tb.sv : bank pipeline and tile port testbench
// ============================================================================

`timescale 1ns / 1ps

module nk_smem_tb;

  import nk_smem_ref_pkg::*;

  // ---------------------------------------------------------------- fixed settings
  localparam int TILE = 5;
  localparam int OWN_PART = 1;
  localparam logic [39:0] TILE_BASE = SMEM_BASE + 40'h0_000A_0000;
  localparam logic [39:0] PEER_BASE = SMEM_BASE + 40'h0_000C_0000;
  localparam int HOT_ROWS = 8;
  localparam int CYCLE_LIMIT = 400000;

  // Named seeds of the random runs
  localparam longint unsigned SEED_MIXED_TRAFFIC = 64'd20261;
  localparam longint unsigned SEED_HOME_HEAVY = 64'd31337;
  localparam longint unsigned SEED_VECTOR_HEAVY = 64'd4242;
  localparam longint unsigned SEED_AFTER_RESET = 64'd77001;

  // ---------------------------------------------------------------- random numbers
  longint unsigned rng_state = 64'd1;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int pick(int limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic bit chance(int percent);
    return pick(100) < percent;
  endfunction

  // ---------------------------------------------------------------- results
  int passed = 0;
  int failed = 0;

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL [cycle %0d] %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------- clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  bit   run_expected = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    run_expected <= rst_n;
    if (cycle > CYCLE_LIMIT) begin
      $display("FAIL cycle watchdog expired at cycle %0d", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------- DUT signals
  logic [2249:0] cfg;
  logic          dreq_valid = 0;
  logic          dreq_ready;
  logic [   3:0] dreq_op = 0;
  logic [   2:0] dreq_size = 0;
  logic [  39:0] dreq_addr = 0;
  logic [  63:0] dreq_wdata = 0;
  logic [   1:0] dreq_id = 0;
  logic          dreq_check = 0;
  logic          dreq_fault;
  logic          drsp_valid;
  logic          drsp_store;
  logic [   1:0] drsp_id;
  logic [  63:0] drsp_data;
  logic          drsp_err;
  logic          ireq_valid = 0;
  logic          ireq_ready;
  logic [  39:0] ireq_addr = 0;
  logic          ireq_fault;
  logic          irsp_valid;
  logic [   1:0] irsp_beat;
  logic [ 127:0] irsp_data;
  logic          irsp_err;
  logic          vlreq_valid = 0;
  logic          vlreq_ready;
  logic          vlreq_we = 0;
  logic [  39:0] vlreq_addr = 0;
  logic [   3:0] vlreq_count = 0;
  logic [  63:0] vlreq_mask = 0;
  logic [ 511:0] vlreq_wdata = 0;
  logic          vlreq_fault;
  logic          vlrsp_valid;
  logic [ 511:0] vlrsp_data;
  logic          vrreq_valid = 0;
  logic          vrreq_ready;
  logic [   3:0] vrreq_op = 0;
  logic [   2:0] vrreq_size = 0;
  logic [  39:0] vrreq_addr = 0;
  logic [  63:0] vrreq_mask = 0;
  logic [ 511:0] vrreq_wdata = 0;
  logic [   3:0] vrreq_id = 0;
  logic          vrreq_fault;
  logic          vrrsp_valid;
  logic [   3:0] vrrsp_id;
  logic          vrrsp_store;
  logic [   1:0] vrrsp_beat;
  logic          vrrsp_last;
  logic [ 127:0] vrrsp_data;
  logic          vrrsp_err;
  logic          tpreq_valid;
  logic          tpreq_ready = 0;
  logic [   1:0] tpreq_src;
  logic [   3:0] tpreq_id;
  logic [   3:0] tpreq_op;
  logic [   2:0] tpreq_size;
  logic [  39:0] tpreq_addr;
  logic [  63:0] tpreq_mask;
  logic [ 511:0] tpreq_wdata;
  logic          tprsp_valid = 0;
  logic          tprsp_ready;
  logic [   1:0] tprsp_src = 0;
  logic [   3:0] tprsp_id = 0;
  logic          tprsp_store = 0;
  logic [   1:0] tprsp_beat = 0;
  logic          tprsp_last = 0;
  logic [ 127:0] tprsp_data = 0;
  logic          tprsp_err = 0;
  logic [   3:0] hreq_valid = 0;
  logic [   3:0] hreq_ready;
  logic [  15:0] hreq_op = 0;
  logic [  11:0] hreq_size = 0;
  logic [ 159:0] hreq_addr = 0;
  logic [ 255:0] hreq_mask = 0;
  logic [2047:0] hreq_wdata = 0;
  logic [  15:0] hreq_hart = 0;
  logic [   3:0] hreq_is_hart = 0;
  logic [   3:0] hnext_valid = 0;
  logic [  15:0] hnext_op = 0;
  logic [  11:0] hnext_size = 0;
  logic [ 159:0] hnext_addr = 0;
  logic [ 255:0] hnext_mask = 0;
  logic [   3:0] hrsp_space = 0;
  logic [   3:0] hrsp_valid;
  logic [   7:0] hrsp_status;
  logic [2047:0] hrsp_data;
  logic [   7:0] trc_valid;
  logic [  31:0] trc_op;
  logic [  87:0] trc_row;
  logic [  31:0] trc_hart;
  logic [   7:0] trc_is_hart;
  logic [  15:0] trc_src;
  logic [ 511:0] trc_rdata;
  logic [  63:0] trc_wmask;
  logic [ 511:0] trc_wdata;
  logic          tport_idle;
  logic          dgrant;
  logic [   1:0] dgrant_id;
  logic [   1:0] dgrant_due = 2'd0;
  logic [   1:0] dgrant_due_id[3];
  logic [  44:0] vlreq_tag = 0;
  logic          vlgrant;
  logic [  44:0] vlgrant_tag;

  nk_smem u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .tile_id_i         (4'(TILE)),
      .dreq_valid_i      (dreq_valid),
      .dreq_ready_o      (dreq_ready),
      .dreq_op_i         (dreq_op),
      .dreq_size_i       (dreq_size),
      .dreq_addr_i       (dreq_addr),
      .dreq_wdata_i      (dreq_wdata),
      .dreq_id_i         (dreq_id),
      .dreq_check_i      (dreq_check),
      .dreq_fault_o      (dreq_fault),
      .drsp_valid_o      (drsp_valid),
      .drsp_store_o      (drsp_store),
      .drsp_id_o         (drsp_id),
      .drsp_data_o       (drsp_data),
      .drsp_err_o        (drsp_err),
      .dgrant_o          (dgrant),
      .dgrant_id_o       (dgrant_id),
      .ireq_valid_i      (ireq_valid),
      .ireq_ready_o      (ireq_ready),
      .ireq_addr_i       (ireq_addr),
      .ireq_fault_o      (ireq_fault),
      .irsp_valid_o      (irsp_valid),
      .irsp_beat_o       (irsp_beat),
      .irsp_data_o       (irsp_data),
      .irsp_err_o        (irsp_err),
      .vlreq_valid_i     (vlreq_valid),
      .vlreq_ready_o     (vlreq_ready),
      .vlreq_we_i        (vlreq_we),
      .vlreq_addr_i      (vlreq_addr),
      .vlreq_count_i     (vlreq_count),
      .vlreq_mask_i      (vlreq_mask),
      .vlreq_wdata_i     (vlreq_wdata),
      .vlreq_tag_i       (vlreq_tag),
      .vlreq_fault_o     (vlreq_fault),
      .vlrsp_valid_o     (vlrsp_valid),
      .vlrsp_data_o      (vlrsp_data),
      .vlgrant_o         (vlgrant),
      .vlgrant_tag_o     (vlgrant_tag),
      .vrreq_valid_i     (vrreq_valid),
      .vrreq_ready_o     (vrreq_ready),
      .vrreq_op_i        (vrreq_op),
      .vrreq_size_i      (vrreq_size),
      .vrreq_addr_i      (vrreq_addr),
      .vrreq_mask_i      (vrreq_mask),
      .vrreq_wdata_i     (vrreq_wdata),
      .vrreq_id_i        (vrreq_id),
      .vrreq_fault_o     (vrreq_fault),
      .vrrsp_valid_o     (vrrsp_valid),
      .vrrsp_id_o        (vrrsp_id),
      .vrrsp_store_o     (vrrsp_store),
      .vrrsp_beat_o      (vrrsp_beat),
      .vrrsp_last_o      (vrrsp_last),
      .vrrsp_data_o      (vrrsp_data),
      .vrrsp_err_o       (vrrsp_err),
      .tpreq_valid_o     (tpreq_valid),
      .tpreq_ready_i     (tpreq_ready),
      .tpreq_src_o       (tpreq_src),
      .tpreq_id_o        (tpreq_id),
      .tpreq_op_o        (tpreq_op),
      .tpreq_size_o      (tpreq_size),
      .tpreq_addr_o      (tpreq_addr),
      .tpreq_mask_o      (tpreq_mask),
      .tpreq_wdata_o     (tpreq_wdata),
      .tprsp_valid_i     (tprsp_valid),
      .tprsp_ready_o     (tprsp_ready),
      .tprsp_src_i       (tprsp_src),
      .tprsp_id_i        (tprsp_id),
      .tprsp_store_i     (tprsp_store),
      .tprsp_beat_i      (tprsp_beat),
      .tprsp_last_i      (tprsp_last),
      .tprsp_data_i      (tprsp_data),
      .tprsp_err_i       (tprsp_err),
      .hreq_valid_i      (hreq_valid),
      .hreq_ready_o      (hreq_ready),
      .hreq_op_i         (hreq_op),
      .hreq_size_i       (hreq_size),
      .hreq_addr_i       (hreq_addr),
      .hreq_mask_i       (hreq_mask),
      .hreq_wdata_i      (hreq_wdata),
      .hreq_hart_i       (hreq_hart),
      .hreq_is_hart_i    (hreq_is_hart),
      .hnext_valid_i     (hnext_valid),
      .hnext_op_i        (hnext_op),
      .hnext_size_i      (hnext_size),
      .hnext_addr_i      (hnext_addr),
      .hnext_mask_i      (hnext_mask),
      .hrsp_space_i      (hrsp_space),
      .hrsp_valid_o      (hrsp_valid),
      .hrsp_status_o     (hrsp_status),
      .hrsp_data_o       (hrsp_data),
      .trc_bank_valid_o  (trc_valid),
      .trc_bank_op_o     (trc_op),
      .trc_bank_row_o    (trc_row),
      .trc_bank_hart_o   (trc_hart),
      .trc_bank_is_hart_o(trc_is_hart),
      .trc_bank_src_o    (trc_src),
      .trc_bank_rdata_o  (trc_rdata),
      .trc_bank_wmask_o  (trc_wmask),
      .trc_bank_wdata_o  (trc_wdata),
      .tport_idle_o      (tport_idle)
  );

  // ---------------------------------------------------------------- request records
  typedef struct {
    int          op;
    int          size;
    logic [39:0] addr;
    logic [63:0] wdata;
    bit          check;
  } core_req_t;

  typedef struct {
    bit           we;
    logic [39:0]  addr;
    int           count;
    logic [63:0]  mask;
    logic [511:0] wdata;
    logic [44:0]  tag;
  } vl_req_t;

  typedef struct {
    int           op;
    int           size;
    logic [39:0]  addr;
    logic [63:0]  mask;
    logic [511:0] wdata;
  } vr_req_t;

  typedef struct {
    int           op;
    int           size;
    logic [39:0]  addr;
    logic [63:0]  mask;
    logic [511:0] wdata;
    int           hart;
    bit           is_hart;
  } home_req_t;

  typedef struct {
    bit          store;
    int          id;
    logic [63:0] data;
  } core_exp_t;

  typedef struct {
    int           count;
    logic [511:0] data;
  } vl_exp_t;

  typedef struct {
    int           beat;
    logic [127:0] data;
  } refill_exp_t;

  typedef struct {
    int           status;
    logic [511:0] data;
  } home_exp_t;

  typedef struct {
    int          op;
    int          row;
    int          hart;
    bit          is_hart;
    int          src;
    logic [63:0] rdata;
    logic [7:0]  wmask;
    logic [63:0] wdata;
  } trace_exp_t;

  typedef struct {
    int           due;
    int           src;
    int           id;
    bit           store;
    int           beat;
    bit           last;
    logic [127:0] data;
    bit           err;
  } beat_t;

  core_req_t               core_q                   [    $];
  logic        [     39:0] refill_q                 [    $];
  vl_req_t                 vl_q                     [    $];
  vr_req_t                 vr_q                     [    $];
  home_req_t               home_q                   [PARTS] [$];
  beat_t                   ni_beats                 [    $];

  core_req_t               core_cur;
  core_req_t               core_pend                [    $];
  int                      core_pend_id             [    $];
  vl_req_t                 vl_pend                  [    $];
  int                      core_pend_at             [    $];
  int                      vl_pend_at               [    $];
  vl_req_t                 vl_cur;
  vr_req_t                 vr_cur;
  home_req_t               home_cur                 [PARTS];

  core_exp_t               exp_core                 [int];
  vl_exp_t                 exp_vl                   [int];
  refill_exp_t             exp_refill               [int];
  home_exp_t               exp_home                 [int];
  trace_exp_t              exp_trace                [int];

  bit                      core_id_busy             [    4];
  bit                      core_id_half             [    4];
  bit                      vr_id_busy               [   16];
  bit                      refill_busy;
  int                      refill_beats_seen;

  smem_ref                 ref_model;

  // ---------------------------------------------------------------- traffic knobs
  int                      tpreq_ready_percent = 70;
  int                      hrsp_space_percent = 80;
  bit                      hrsp_space_toggle        [PARTS];
  bit                      regulator_on = 1'b0;
  int                      local_words = 0;
  int                      wait_core = 0;
  int                      wait_refill = 0;
  int                      wait_vector = 0;
  int                      wait_home                [PARTS];
  bit                      space_before             [PARTS];
  int                      wait_worst = 0;
  int                      wait_bound = 0;
  int                      vector_grants = 0;
  int                      sc_success_count = 0;
  int                      sc_fail_count = 0;
  int                      stat_local = 0;
  int                      stat_remote = 0;
  int                      stat_fault = 0;
  int                      stat_check = 0;
  int                      stat_home = 0;
  int                      stat_home_blocked = 0;
  int                      stat_rmw_words = 0;
  int                      stat_collisions = 0;
  int                      stat_vl_second = 0;
  int                      stat_core_between = 0;
  int                      home_cycles              [PARTS];
  bit                      traffic_stop = 1'b0;

  // ---------------------------------------------------------------- sampled handshakes
  bit                      core_fire;
  bit                      refill_fire;
  bit                      vl_fire;
  bit                      vr_fire;
  bit                      tpreq_fire;
  bit                      tprsp_fire;
  bit          [PARTS-1:0] home_fire;

  function automatic logic [39:0] local_addr(int row, int bank, int offset);
    return TILE_BASE + 40'(row * 64 + bank * 8 + offset);
  endfunction

  function automatic int bank_of(logic [39:0] addr);
    return int'(addr[5:3]);
  endfunction

  function automatic int row_of(logic [39:0] addr);
    return int'(addr[16:6]);
  endfunction

  function automatic bit core_needs_id(int op);
    return op != OP_WRITE;
  endfunction

  function automatic int free_core_id();
    for (int i = 0; i < 4; i++) if (!core_id_busy[i]) return i;
    return -1;
  endfunction

  function automatic int free_vr_id();
    for (int i = 0; i < 16; i++) if (!vr_id_busy[i]) return i;
    return -1;
  endfunction

  // ---------------------------------------------------------------- load grant
  // A granted local load is answered exactly two cycles later with its entry.
  always @(posedge clk) begin
    dgrant_due       <= {dgrant_due[0], rst_n && dgrant};
    dgrant_due_id[1] <= dgrant_id;
    dgrant_due_id[2] <= dgrant_due_id[1];
    if (rst_n && dgrant_due[1]) begin
      check(drsp_valid && !drsp_store && drsp_id == dgrant_due_id[2],
            $sformatf("load granted with entry %0d is answered two cycles later", dgrant_due_id[2]));
    end
  end

  // ---------------------------------------------------------------- drivers
  // Requests change only after the rising edge, like a flop-driven requester.
  always @(posedge clk) begin
    int id;
    tpreq_ready <= chance(tpreq_ready_percent);
    for (int p = 0; p < PARTS; p++) begin
      if (hrsp_space_toggle[p]) hrsp_space[p] <= !hrsp_space[p];
      else hrsp_space[p] <= chance(hrsp_space_percent);
    end

    if (!rst_n) begin
      dreq_valid  <= 1'b0;
      ireq_valid  <= 1'b0;
      vlreq_valid <= 1'b0;
      vrreq_valid <= 1'b0;
      hreq_valid  <= '0;
      tprsp_valid <= 1'b0;
    end else begin
      // core
      if (!dreq_valid || core_fire) begin
        dreq_valid <= 1'b0;
        if (core_q.size() > 0) begin
          id = core_needs_id(core_q[0].op) ? free_core_id() : 0;
          if (id >= 0) begin
            core_cur = core_q.pop_front();
            if (core_needs_id(core_cur.op)) core_id_busy[id] = 1'b1;
            dreq_valid <= 1'b1;
            dreq_op    <= 4'(core_cur.op);
            dreq_size  <= 3'(core_cur.size);
            dreq_addr  <= core_cur.addr;
            dreq_wdata <= core_cur.wdata;
            dreq_id    <= 2'(id);
            dreq_check <= core_cur.check;
          end
        end
      end

      // refill, one line at a time
      if (!ireq_valid || refill_fire) begin
        ireq_valid <= 1'b0;
        if (refill_q.size() > 0 && !refill_busy) begin
          refill_busy = 1'b1;
          ireq_valid <= 1'b1;
          ireq_addr  <= refill_q.pop_front();
        end
      end

      // vector local port
      if (!vlreq_valid || vl_fire) begin
        vlreq_valid <= 1'b0;
        if (vl_q.size() > 0) begin
          vl_cur = vl_q.pop_front();
          vlreq_valid <= 1'b1;
          vlreq_we    <= vl_cur.we;
          vlreq_addr  <= vl_cur.addr;
          vlreq_count <= 4'(vl_cur.count);
          vlreq_mask  <= vl_cur.mask;
          vlreq_wdata <= vl_cur.wdata;
          vl_cur.tag = {rand64()}[44:0];
          vlreq_tag <= vl_cur.tag;
        end
      end

      // vector remote port
      if (!vrreq_valid || vr_fire) begin
        vrreq_valid <= 1'b0;
        id = free_vr_id();
        if (vr_q.size() > 0 && id >= 0) begin
          vr_cur = vr_q.pop_front();
          vr_id_busy[id] = 1'b1;
          vrreq_valid <= 1'b1;
          vrreq_op    <= 4'(vr_cur.op);
          vrreq_size  <= 3'(vr_cur.size);
          vrreq_addr  <= vr_cur.addr;
          vrreq_mask  <= vr_cur.mask;
          vrreq_wdata <= vr_cur.wdata;
          vrreq_id    <= 4'(id);
        end
      end

      // home queues
      for (int p = 0; p < PARTS; p++) begin
        if (!hreq_valid[p] || home_fire[p]) begin
          hreq_valid[p] <= 1'b0;
          if (home_q[p].size() > 0) begin
            home_cur[p] = home_q[p].pop_front();
            hreq_valid[p]          <= 1'b1;
            hreq_op[4*p+:4]        <= 4'(home_cur[p].op);
            hreq_size[3*p+:3]      <= 3'(home_cur[p].size);
            hreq_addr[40*p+:40]    <= home_cur[p].addr;
            hreq_mask[64*p+:64]    <= home_cur[p].mask;
            hreq_wdata[512*p+:512] <= home_cur[p].wdata;
            hreq_hart[4*p+:4]      <= 4'(home_cur[p].hart);
            hreq_is_hart[p]        <= home_cur[p].is_hart;
          end
        end
      end

      // entry behind each home queue head, as the NI shows it
      for (int p = 0; p < PARTS; p++) begin
        hnext_valid[p] <= home_q[p].size() > 0;
        if (home_q[p].size() > 0) begin
          hnext_op[4*p+:4]     <= 4'(home_q[p][0].op);
          hnext_size[3*p+:3]   <= 3'(home_q[p][0].size);
          hnext_addr[40*p+:40] <= home_q[p][0].addr;
          hnext_mask[64*p+:64] <= home_q[p][0].mask;
        end
      end

      // NI response beats, in order, each when due
      if (!tprsp_valid || tprsp_fire) begin
        tprsp_valid <= 1'b0;
        if (ni_beats.size() > 0 && ni_beats[0].due <= cycle) begin
          tprsp_valid <= 1'b1;
          tprsp_src   <= 2'(ni_beats[0].src);
          tprsp_id    <= 4'(ni_beats[0].id);
          tprsp_store <= ni_beats[0].store;
          tprsp_beat  <= 2'(ni_beats[0].beat);
          tprsp_last  <= ni_beats[0].last;
          tprsp_data  <= ni_beats[0].data;
          tprsp_err   <= ni_beats[0].err;
          void'(ni_beats.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------- model hooks
  task automatic expect_trace(int bank, int row, int op, int hart, bit is_hart, int src,
                              word_result_t result, int at);
    trace_exp_t entry;
    entry.op      = op;
    entry.row     = row;
    entry.hart    = is_hart ? hart : 0;
    entry.is_hart = is_hart;
    entry.src     = src;
    entry.rdata   = result.old_word;
    entry.wmask   = result.wmask;
    entry.wdata   = result.new_word;
    check(!exp_trace.exists(at * 8 + bank), "two accesses of one bank in one cycle");
    exp_trace[at*8+bank] = entry;
  endtask

  task automatic schedule_remote(int src, int id, int op, int size, logic [39:0] addr);
    beat_t beat;
    int    delay;
    int    beats;
    int    first;
    bit    err;
    delay = 3 + pick(18);
    err   = chance(6);
    if (op == OP_WRITE) begin
      beats = 1;
      first = int'(addr[5:4]);
    end else if (size <= 4) begin
      beats = 1;
      first = int'(addr[5:4]);
    end else begin
      beats = (size == 5) ? 2 : 4;
      first = (size == 5) ? int'({addr[5], 1'b0}) : 0;
    end
    for (int i = 0; i < beats; i++) begin
      beat.due   = cycle + delay;
      beat.src   = src;
      beat.id    = id;
      beat.store = (op == OP_WRITE);
      beat.beat  = first + i;
      beat.last  = (i == beats - 1);
      beat.data  = err ? '0 : {rand64(), rand64()};
      beat.err   = err;
      ni_beats.push_back(beat);
    end
  endtask

  // The tile port takes a core request into its register at the handshake,
  // and the bank grant or the NI handshake performs it later.
  task automatic on_core_fire();
    bit fault;
    fault = ref_model.core_fault(core_cur.op, core_cur.size, core_cur.addr);
    check(dreq_fault == fault, $sformatf(
          "core fault %0b, expected %0b, op %0d addr %h",
          dreq_fault,
          fault,
          core_cur.op,
          core_cur.addr
          ));
    if (fault || core_cur.check) begin
      if (fault) stat_fault++;
      else stat_check++;
      if (core_needs_id(core_cur.op)) core_id_busy[dreq_id] = 1'b0;
      return;
    end
    check(core_pend.size() == 0 || u_dut.grant[0] || (tpreq_fire && tpreq_src == 2'd0),
          "core request taken while the register holds one");
    core_pend.push_back(core_cur);
    core_pend_id.push_back(int'(dreq_id));
    // Take order in half cycles: a vector request taken in the same cycle is older
    core_pend_at.push_back(2 * cycle + (vl_fire ? 1 : 0));
  endtask

  task automatic on_core_grant();
    int                 bank;
    int                 row;
    int                 id;
    core_req_t          request;
    word_result_t       result;
    core_exp_t          expect_rsp;
    if (core_pend.size() == 0) begin
      check(1'b0, "core grant without a request");
      return;
    end
    request = core_pend.pop_front();
    id = core_pend_id.pop_front();
    check(vl_pend.size() == 0 || vl_pend_at[0] > core_pend_at[0],
          "core request granted ahead of an older vector local request");
    void'(core_pend_at.pop_front());
    check(ref_model.is_local(request.addr), "remote core request granted a bank");
    bank = bank_of(request.addr);
    row = row_of(request.addr);
    result = ref_model.access(bank, row, request.op, size_mask(request.size, request.addr[2:0]),
                              request.wdata, TILE, 1'b1);
    expect_rsp.store = (request.op == OP_WRITE);
    expect_rsp.id = id;
    expect_rsp.data = result.rsp;
    exp_core[cycle+2] = expect_rsp;
    expect_trace(bank, row, request.op, TILE, 1'b1, 0, result, cycle + 2);
    if (request.op == OP_SC && !result.sc_failed) sc_success_count++;
    if (request.op == OP_SC && result.sc_failed) sc_fail_count++;
    if (regulator_on) local_words++;
    stat_local++;
  endtask

  task automatic on_core_send();
    logic      [7:0] mask;
    int              id;
    core_req_t       request;
    if (core_pend.size() == 0) begin
      check(1'b0, "core request on the NI channel without a request");
      return;
    end
    request = core_pend.pop_front();
    id = core_pend_id.pop_front();
    void'(core_pend_at.pop_front());
    check(!ref_model.is_local(request.addr), "local core request sent to the NI");
    check(
        tpreq_op == 4'(request.op) && tpreq_addr == request.addr
          && tpreq_size == 3'(request.size) && tpreq_id == 4'(id),
        "remote core request fields");
    mask = size_mask(request.size, request.addr[2:0]);
    check(tpreq_mask == (64'(mask) << (8 * bank_of(request.addr))), "remote core byte mask");
    check(tpreq_wdata[64*bank_of(request.addr)+:64] == request.wdata, "remote core data lane");
    if (core_needs_id(request.op)) core_id_half[id] = request.addr[3];
    stat_remote++;
    schedule_remote(0, id, request.op, request.size, request.addr);
  endtask

  task automatic on_refill_fire();
    bit                   fault;
    word_result_t         result;
    refill_exp_t          expect_beat;
    logic         [511:0] line;
    fault = ref_model.refill_fault(ireq_addr);
    check(ireq_fault == fault, $sformatf(
          "refill fault %0b, expected %0b at %h", ireq_fault, fault, ireq_addr));
    if (fault) begin
      refill_busy = 1'b0;
      return;
    end
    refill_beats_seen = 0;
    if (ref_model.is_local(ireq_addr)) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        result = ref_model.access(bank, row_of(ireq_addr), OP_FETCH, 8'h00, '0, TILE, 1'b1);
        line[64*bank+:64] = result.rsp;
        expect_trace(bank, row_of(ireq_addr), OP_FETCH, TILE, 1'b1, 1, result, cycle + 2);
      end
      for (int beat = 0; beat < 4; beat++) begin
        expect_beat.beat = beat;
        expect_beat.data = line[128*beat+:128];
        exp_refill[cycle+2+beat] = expect_beat;
      end
      if (regulator_on) local_words += 8;
    end else begin
      check(tpreq_fire && tpreq_src == 2'd1 && tpreq_addr == ireq_addr && tpreq_op == 4'(OP_FETCH),
            "remote refill not on the NI channel");
      schedule_remote(1, 0, OP_FETCH, 6, ireq_addr);
    end
  endtask

  task automatic on_vl_fire();
    bit fault;
    fault = ref_model.vlocal_fault(vl_cur.we, vl_cur.addr, vl_cur.count);
    check(vlreq_fault == fault, $sformatf(
          "vector local fault %0b, expected %0b at %h count %0d",
          vlreq_fault,
          fault,
          vl_cur.addr,
          vl_cur.count
          ));
    if (fault) return;
    check(vl_pend.size() + (u_dut.grant[2] ? 1 : 0) < 2,
          "vector request taken while both registers hold one");
    if (vl_pend.size() > 0) stat_vl_second++;
    vl_pend.push_back(vl_cur);
    vl_pend_at.push_back(2 * cycle);
  endtask

  task automatic on_vl_grant();
    logic         [39:0] addr;
    logic         [ 7:0] mask;
    vl_req_t             request;
    word_result_t        result;
    vl_exp_t             expect_rsp;
    if (vl_pend.size() == 0) begin
      check(1'b0, "vector grant without a request");
      return;
    end
    request = vl_pend.pop_front();
    check(vlgrant && vlgrant_tag == request.tag, "vector grant pulse or tag");
    check(core_pend.size() == 0 || !ref_model.is_local(core_pend[0].addr)
            || core_pend_at[0] > vl_pend_at[0],
          "vector local request granted ahead of an older core request");
    void'(vl_pend_at.pop_front());
    vector_grants++;
    expect_rsp.count = request.count;
    expect_rsp.data  = '0;
    for (int k = 0; k < request.count; k++) begin
      addr = request.addr + 40'(8 * k);
      mask = request.mask[8*k+:8];
      if (request.we && mask == 8'h00) continue;
      result = ref_model.access(bank_of(addr), row_of(addr), request.we ? OP_WRITE : OP_READ, mask,
                                request.wdata[64*k+:64], TILE, 1'b1);
      expect_rsp.data[64*k+:64] = result.rsp;
      expect_trace(bank_of(addr), row_of(addr), request.we ? OP_WRITE : OP_READ, TILE, 1'b1, 2,
                   result, cycle + 2);
      if (regulator_on) local_words++;
    end
    if (!request.we) exp_vl[cycle+2] = expect_rsp;
  endtask

  task automatic on_vr_fire();
    bit fault;
    fault = ref_model.vremote_fault(vr_cur.op, vr_cur.addr);
    check(vrreq_fault == fault, $sformatf(
          "vector remote fault %0b, expected %0b at %h", vrreq_fault, fault, vr_cur.addr));
    if (fault) begin
      vr_id_busy[vrreq_id] = 1'b0;
      return;
    end
    check(
        tpreq_fire && tpreq_src == 2'd2 && tpreq_addr == vr_cur.addr
          && tpreq_op == 4'(vr_cur.op) && tpreq_size == 3'(vr_cur.size) && tpreq_id == vrreq_id
          && tpreq_mask == vr_cur.mask && tpreq_wdata == vr_cur.wdata,
        "remote vector request fields");
    schedule_remote(2, int'(vrreq_id), vr_cur.op, vr_cur.size, vr_cur.addr);
  endtask

  task automatic on_home_fire(int p);
    home_req_t          request;
    home_exp_t          expect_rsp;
    int                 first;
    int                 words;
    logic         [7:0] mask;
    word_result_t       result;
    bit                 blocked;
    request = home_cur[p];
    check(hrsp_space[p], "home request granted without response space");
    blocked = ref_model.home_blocked(p, request.op, request.size, request.addr);
    expect_rsp.status = blocked ? 1 : 0;
    expect_rsp.data = '0;
    stat_home++;
    if (blocked) stat_home_blocked++;
    if (!blocked) begin
      if (request.size <= 3) begin
        first = bank_of(request.addr);
        words = 1;
      end else begin
        words = 1 << (request.size - 3);
        first = bank_of(request.addr) & ~(words - 1);
      end
      for (int bank = first; bank < first + words; bank++) begin
        mask = (request.size <= 3) ? size_mask(request.size, request.addr[2:0]) :
            request.mask[8*bank+:8];
        if (request.op == OP_WRITE && mask == 8'h00) continue;
        result = ref_model.access(
            bank,
            row_of(
                request.addr
            ),
            request.op,
            mask,
            request.wdata[64*bank+:64],
            request.hart,
            request.is_hart
        );
        expect_rsp.data[64*bank+:64] = result.rsp;
        expect_trace(bank, row_of(request.addr), request.op, request.hart, request.is_hart, 3,
                     result, cycle + 2);
        if (request.op == OP_SC && !result.sc_failed) sc_success_count++;
        if (request.op == OP_SC && result.sc_failed) sc_fail_count++;
        home_cycles[p] += (request.op == OP_SC || is_amo(
            request.op
        ) || (request.op == OP_WRITE && mask != 8'hff)) ? 2 : 1;
      end
    end
    exp_home[(cycle+2)*4+p] = expect_rsp;
  endtask

  // ---------------------------------------------------------------- checks
  task automatic check_responses();
    core_exp_t   core_rsp;
    refill_exp_t refill_rsp;
    vl_exp_t     vl_rsp;
    home_exp_t   home_rsp;
    trace_exp_t  trace;
    bit          core_remote;
    bit          core_local;
    bit          refill_remote;

    // core data port: the local response has priority over a remote beat
    core_remote = tprsp_valid && tprsp_src == 2'd0;
    core_local  = exp_core.exists(cycle);
    if (core_local) begin
      core_rsp = exp_core[cycle];
      exp_core.delete(cycle);
      check(drsp_valid && !drsp_err && drsp_store == core_rsp.store && drsp_id == 2'(core_rsp.id),
            "local core response missing or wrong tag");
      if (!core_rsp.store) begin
        check(drsp_data == core_rsp.data, $sformatf(
              "core read data %h, expected %h", drsp_data, core_rsp.data));
        core_id_busy[core_rsp.id] = 1'b0;
      end
      check(!(core_remote && tprsp_ready), "remote core beat taken beside a local response");
      if (core_remote) stat_collisions++;
    end else if (core_remote && tprsp_ready) begin
      check(
          drsp_valid && drsp_err == tprsp_err && drsp_store == tprsp_store
            && drsp_id == tprsp_id[1:0],
          "remote core response not forwarded");
      if (!tprsp_store) begin
        check(drsp_data == (core_id_half[tprsp_id[1:0]] ? tprsp_data[127:64] : tprsp_data[63:0]),
              "remote core response data half");
        core_id_busy[tprsp_id[1:0]] = 1'b0;
      end
    end else begin
      check(!drsp_valid, "core response without a request");
    end
    if (core_remote && !core_local)
      check(tprsp_ready || !run_expected, "remote core beat refused without cause");

    // refill port
    refill_remote = tprsp_valid && tprsp_src == 2'd1;
    if (exp_refill.exists(cycle)) begin
      refill_rsp = exp_refill[cycle];
      exp_refill.delete(cycle);
      check(
          irsp_valid && !irsp_err && irsp_beat == 2'(refill_rsp.beat)
            && irsp_data == refill_rsp.data,
          "local refill beat");
      check(!(refill_remote && tprsp_ready), "remote refill beat taken beside a local beat");
      if (refill_rsp.beat == 3) refill_busy = 1'b0;
    end else if (refill_remote && tprsp_ready) begin
      check(
          irsp_valid && irsp_beat == tprsp_beat && irsp_data == tprsp_data && irsp_err == tprsp_err,
          "remote refill beat not forwarded");
      if (tprsp_last) refill_busy = 1'b0;
    end else begin
      check(!irsp_valid, "refill beat without a request");
    end

    // vector ports
    if (exp_vl.exists(cycle)) begin
      vl_rsp = exp_vl[cycle];
      exp_vl.delete(cycle);
      check(vlrsp_valid, "local vector read data missing");
      for (int k = 0; k < vl_rsp.count; k++) begin
        check(
            vlrsp_data[64*k+:64] == vl_rsp.data[64*k+:64], $sformatf(
            "vector read word %0d: %h, expected %h", k, vlrsp_data[64*k+:64], vl_rsp.data[64*k+:64]
            ));
      end
    end else begin
      check(!vlrsp_valid, "vector read data without a request");
    end
    if (tprsp_valid && tprsp_src == 2'd2 && tprsp_ready) begin
      check(
          vrrsp_valid && vrrsp_id == tprsp_id && vrrsp_beat == tprsp_beat
            && vrrsp_last == tprsp_last && vrrsp_data == tprsp_data && vrrsp_err == tprsp_err
            && vrrsp_store == tprsp_store,
          "remote vector beat not forwarded");
      if (tprsp_last) vr_id_busy[tprsp_id] = 1'b0;
    end else begin
      check(!vrrsp_valid, "vector remote beat without a request");
    end

    // home responses
    for (int p = 0; p < PARTS; p++) begin
      if (exp_home.exists(cycle * 4 + p)) begin
        home_rsp = exp_home[cycle*4+p];
        exp_home.delete(cycle * 4 + p);
        check(hrsp_valid[p] && hrsp_status[2*p+:2] == 2'(home_rsp.status), $sformatf(
              "home response of partition %0d", p));
        check(hrsp_data[512*p+:512] == home_rsp.data, $sformatf(
              "home response data of partition %0d", p));
      end else begin
        check(!hrsp_valid[p], $sformatf("home response of partition %0d without a request", p));
      end
    end

    // bank trace
    for (int bank = 0; bank < BANKS; bank++) begin
      if (exp_trace.exists(cycle * 8 + bank)) begin
        trace = exp_trace[cycle*8+bank];
        exp_trace.delete(cycle * 8 + bank);
        check(
            trc_valid[bank] && trc_op[4*bank+:4] == 4'(trace.op)
              && trc_row[11*bank+:11] == 11'(trace.row) && trc_hart[4*bank+:4] == 4'(trace.hart)
              && trc_is_hart[bank] == trace.is_hart && trc_src[2*bank+:2] == 2'(trace.src),
            $sformatf("bank %0d trace fields", bank));
        check(
            trc_rdata[64*bank+:64] == trace.rdata && trc_wmask[8*bank+:8] == trace.wmask
              && trc_wdata[64*bank+:64] == trace.wdata,
            $sformatf(
            "bank %0d trace data: rdata %h wmask %h wdata %h, expected %h %h %h",
            bank,
            trc_rdata[64*bank+:64],
            trc_wmask[8*bank+:8],
            trc_wdata[64*bank+:64],
            trace.rdata,
            trace.wmask,
            trace.wdata
            ));
      end else begin
        check(!trc_valid[bank], $sformatf("bank %0d trace without an access", bank));
      end
    end
  endtask

  // Any request, remote ones included, must move within a generous limit
  localparam int STALL_LIMIT = 3000;
  int stall_core = 0;
  int stall_refill = 0;
  int stall_vector = 0;
  int stall_remote = 0;

  task automatic track_stall(inout int count, input bit waiting, input string who);
    count = waiting ? count + 1 : 0;
    if (count == STALL_LIMIT) check(1'b0, $sformatf("%s stalled for %0d cycles", who, count));
  endtask

  // Cycles a request waits while it could be served, against the bound
  task automatic track_wait(inout int count, input bit waiting, input string who);
    if (waiting) begin
      count++;
      if (count > wait_worst) wait_worst = count;
      if (count == wait_bound + 1) check(1'b0, $sformatf("%s waited past the bound", who));
    end else begin
      count = 0;
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      check(
          !(dreq_ready || ireq_ready || vlreq_ready || vrreq_ready || tprsp_ready
              || hreq_ready != 4'b0),
          "a port is ready during reset");
    end else begin
      core_fire   = dreq_valid && dreq_ready;
      refill_fire = ireq_valid && ireq_ready;
      vl_fire     = vlreq_valid && vlreq_ready;
      vr_fire     = vrreq_valid && vrreq_ready;
      tpreq_fire  = tpreq_valid && tpreq_ready;
      tprsp_fire  = tprsp_valid && tprsp_ready;
      home_fire   = hreq_valid & hreq_ready;

      if (!run_expected) begin
        check(!(core_fire || refill_fire || vl_fire || vr_fire || home_fire != 0),
              "transfer accepted in the first cycle after reset");
      end
      if (dreq_valid && run_expected && core_pend.size() == 0)
        check(dreq_ready, "core request refused with the register empty");
      // The vector local ready is a flip-flop set while the second register
      // is empty (interface Section 8.1).
      if (run_expected)
        check(vlreq_ready == (vl_pend.size() < 2),
              "vector local ready against the requests taken and not yet granted");
      if (core_pend.size() > 0 && vl_pend.size() == 2 && ref_model.is_local(core_pend[0].addr)
          && vl_pend_at[0] < core_pend_at[0] && core_pend_at[0] < vl_pend_at[1])
        stat_core_between++;

      check(tport_idle == (core_pend.size() == 0 && vl_pend.size() == 0),
            "tile port idle flag against the requests taken and not yet performed");
      check_responses();

      // The register is granted or sent before the request of this cycle
      // enters it.
      if (u_dut.grant[0]) on_core_grant();
      if (tpreq_fire && tpreq_src == 2'd0) on_core_send();
      if (u_dut.grant[2]) on_vl_grant();
      else check(!vlgrant, "vector grant pulse without a grant");
      if (core_fire) on_core_fire();
      if (refill_fire) on_refill_fire();
      if (vl_fire) on_vl_fire();
      if (vr_fire) on_vr_fire();
      for (int p = 0; p < PARTS; p++) if (home_fire[p]) on_home_fire(p);
      check(
          !tpreq_fire || (tpreq_src == 2'd0) || (refill_fire && tpreq_src == 2'd1)
            || (vr_fire && tpreq_src == 2'd2),
          "NI request without a requester handshake");

      track_stall(stall_core, dreq_valid && !dreq_ready, "core request");
      track_stall(stall_refill, ireq_valid && !ireq_ready, "refill request");
      track_stall(stall_vector, vlreq_valid && !vlreq_ready, "vector local request");
      track_stall(stall_remote, vrreq_valid && !vrreq_ready, "vector remote request");
      track_wait(wait_core, core_pend.size() > 0 && !u_dut.grant[0] && !regulator_on
                 && ref_model.is_local(core_pend[0].addr), "core request");
      track_wait(wait_refill, ireq_valid && !ireq_ready && !regulator_on && ref_model.is_local(
                 ireq_addr), "refill request");
      track_wait(wait_vector, vl_pend.size() > 0 && !u_dut.grant[2] && !regulator_on,
                 "vector request");
      for (int p = 0; p < PARTS; p++) begin
        // A home request is a source while its space is high in this cycle
        // and the one before (interface Section 8.9).
        if (!hreq_valid[p] || hreq_ready[p]) wait_home[p] = 0;
        else if (hrsp_space[p] && space_before[p])
          track_wait(wait_home[p], 1'b1, $sformatf("home request %0d", p));
        space_before[p] = hrsp_space[p];
      end
    end
  end

  // ---------------------------------------------------------------- stimulus helpers
  task automatic apply_cfg();
    cfg = ref_model.cfg_bus();
  endtask

  function automatic int progress_bound();
    int total;
    total = 0;
    for (int p = 0; p < PARTS; p++)
    total += 48 * ((ref_model.weight[p] == 0) ? 1 : int'(ref_model.weight[p]));
    return 4 * total;
  endfunction

  task automatic push_core(int op, int size, logic [39:0] addr, logic [63:0] wdata);
    core_req_t request;
    request.op    = op;
    request.size  = size;
    request.addr  = addr;
    request.wdata = wdata;
    request.check = 1'b0;
    core_q.push_back(request);
  endtask

  task automatic push_home(int p, int op, int size, logic [39:0] addr, logic [63:0] mask,
                           logic [511:0] wdata, int hart, bit is_hart);
    home_req_t request;
    request.op      = op;
    request.size    = size;
    request.addr    = addr;
    request.mask    = mask;
    request.wdata   = wdata;
    request.hart    = hart;
    request.is_hart = is_hart;
    home_q[p].push_back(request);
  endtask

  task automatic push_home_word(int p, int op, int size, logic [39:0] addr, logic [63:0] word,
                                int hart);
    push_home(p, op, size, addr, 64'(size_mask(size, addr[2:0])) << (8 * bank_of(addr)), {8{word}},
              hart, 1'b1);
  endtask

  task automatic push_vl(bit we, logic [39:0] addr, int count, logic [63:0] mask,
                         logic [511:0] wdata);
    vl_req_t request;
    request.we    = we;
    request.addr  = addr;
    request.count = count;
    request.mask  = mask;
    request.wdata = wdata;
    vl_q.push_back(request);
  endtask

  task automatic push_vr(int op, int size, logic [39:0] addr, logic [63:0] mask,
                         logic [511:0] wdata);
    vr_req_t request;
    request.op    = op;
    request.size  = size;
    request.addr  = addr;
    request.mask  = mask;
    request.wdata = wdata;
    vr_q.push_back(request);
  endtask

  function automatic logic [511:0] random_block();
    logic [511:0] block;
    for (int i = 0; i < 8; i++) block[64*i+:64] = rand64();
    return block;
  endfunction

  function automatic bit idle();
    bit busy;
    busy = core_q.size() > 0 || refill_q.size() > 0 || vl_q.size() > 0 || vr_q.size() > 0
        || ni_beats.size() > 0 || dreq_valid || ireq_valid || vlreq_valid || vrreq_valid
        || hreq_valid != 0 || tprsp_valid || refill_busy
        || exp_core.size() > 0 || exp_vl.size() > 0 || exp_refill.size() > 0
        || exp_home.size() > 0 || exp_trace.size() > 0
        || core_pend.size() > 0 || vl_pend.size() > 0;
    for (int p = 0; p < PARTS; p++) busy = busy || home_q[p].size() > 0;
    for (int i = 0; i < 4; i++) busy = busy || core_id_busy[i];
    for (int i = 0; i < 16; i++) busy = busy || vr_id_busy[i];
    return !busy;
  endfunction

  task automatic drain(string phase);
    int start;
    start = cycle;
    while (!idle()) begin
      @(negedge clk);
      if (cycle - start > 50000) begin
        check(1'b0, $sformatf("%s did not drain", phase));
        return;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  // Whole-word writes of the hot rows and the rows the directed tests use
  task automatic init_memory();
    for (int row = 0; row <= HOT_ROWS; row++) begin
      push_vl(1'b1, local_addr(row, 0, 0), 8, {64{1'b1}}, random_block());
    end
    push_vl(1'b1, local_addr(63, 0, 0), 8, {64{1'b1}}, random_block());
    push_vl(1'b1, local_addr(200, 0, 0), 8, {64{1'b1}}, random_block());
    push_vl(1'b1, local_addr(2047, 0, 0), 8, {64{1'b1}}, random_block());
    // The read-only page is written by a partition that may write it
    for (int row = 64; row < 72; row++) begin
      push_home(0, OP_WRITE, 6, local_addr(row, 0, 0), {64{1'b1}}, random_block(), 0, 1'b1);
    end
    drain("memory initialization");
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // ---------------------------------------------------------------- random traffic
  function automatic logic [39:0] random_local(int size);
    logic [39:0] addr;
    addr = local_addr(pick(HOT_ROWS), pick(8), pick(8));
    return addr & ~40'((1 << size) - 1);
  endfunction

  task automatic random_core();
    int op;
    int size;
    logic [39:0] addr;
    case (pick(
        10
    ))
      0, 1, 2: op = OP_READ;
      3, 4, 5: op = OP_WRITE;
      6: op = OP_LR;
      7: op = OP_SC;
      default: op = OP_AMOSWAP + pick(9);
    endcase
    size = is_atomic(op) ? 2 + pick(2) : pick(4);
    addr = random_local(size);
    case (pick(
        20
    ))
      0: addr = DRAM_BASE + 40'(pick(4096) * 8);
      1: addr = PEER_BASE + 40'(pick(512) * 8);
      2: addr = CTRL_BASE + 40'(pick(64) * 8);
      3: addr = TILE_BASE + 40'h1000 + 40'(pick(64) * 8);
      4: addr = 40'h00_4000_0000;
      default: ;
    endcase
    addr = addr & ~40'((1 << size) - 1);
    push_core(op, size, addr, rand64());
    // An SC that the core fails itself comes as a check-only request
    if (op == OP_SC && pick(2) == 0) core_q[$].check = 1'b1;
  endtask

  task automatic random_home(int p);
    int op;
    int size;
    logic [39:0] addr;
    logic [63:0] mask;
    case (pick(
        12
    ))
      0, 1, 2: op = OP_READ;
      3, 4, 5: op = OP_WRITE;
      6: op = OP_LR;
      7: op = OP_SC;
      8: op = OP_FETCH;
      9: op = 14;
      default: op = OP_AMOSWAP + pick(9);
    endcase
    if (op == OP_FETCH) size = 6;
    else if (is_atomic(op)) size = 2 + pick(2);
    else size = pick(7);
    addr = random_local(size);
    if (chance(5)) addr = PEER_BASE;
    if (chance(5)) addr = local_addr(200, pick(8), 0) & ~40'((1 << size) - 1);
    mask = 0;
    for (int i = 0; i < 8; i++) begin
      case (pick(
          4
      ))
        0: mask[8*i+:8] = 8'h00;
        1: mask[8*i+:8] = 8'(rand64());
        default: mask[8*i+:8] = 8'hff;
      endcase
    end
    if (size <= 3) mask = 64'(size_mask(size, addr[2:0])) << (8 * bank_of(addr));
    push_home(p, op, size, addr, mask, random_block(), pick(HARTS), !chance(10));
  endtask

  task automatic random_vector();
    logic [63:0] mask;
    int count;
    count = 1 + pick(8);
    for (int i = 0; i < 8; i++) begin
      case (pick(
          4
      ))
        0: mask[8*i+:8] = 8'h00;
        1: mask[8*i+:8] = 8'(rand64());
        default: mask[8*i+:8] = 8'hff;
      endcase
    end
    push_vl(chance(50), local_addr(pick(HOT_ROWS), pick(8), 0), count, mask, random_block());
  endtask

  task automatic random_traffic(longint unsigned seed, int length, int core_rate, int home_rate,
                                int vector_rate);
    rng_state  = seed;
    wait_bound = progress_bound();
    for (int i = 0; i < length && !traffic_stop; i++) begin
      @(negedge clk);
      if (traffic_stop) break;
      if (core_q.size() < 4 && chance(core_rate)) random_core();
      if (refill_q.size() == 0 && chance(3))
        refill_q.push_back(chance(70) ? local_addr(pick(HOT_ROWS), 0, 0) : DRAM_BASE + 40'(pick(64
                           ) * 64));
      if (vl_q.size() < 2 && chance(vector_rate)) random_vector();
      if (vr_q.size() < 2 && chance(4))
        push_vr(chance(50) ? OP_WRITE : OP_READ, 3 + pick(4), DRAM_BASE + 40'(pick(64) * 64),
                {64{1'b1}}, random_block());
      for (int p = 0; p < PARTS; p++) if (home_q[p].size() < 3 && chance(home_rate)) random_home(p);
    end
  endtask

  // ---------------------------------------------------------------- directed tests
  task automatic test_read_modify_write_hazards();
    logic [39:0] word;
    word = local_addr(1, 2, 0);
    // sw then lw
    push_core(OP_WRITE, 2, word + 4, 64'h1122_3344_0000_0000);
    push_core(OP_READ, 3, word, 0);
    // sw then sd, then ld
    push_core(OP_WRITE, 2, word, 64'h0000_0000_5566_7788);
    push_core(OP_WRITE, 3, word, 64'hdead_beef_cafe_f00d);
    push_core(OP_READ, 3, word, 0);
    // byte stores back to back, then a load
    for (int i = 0; i < 8; i++) push_core(OP_WRITE, 0, word + 40'(i), 64'(i + 1) << (8 * i));
    push_core(OP_READ, 3, word, 0);
    drain("store and load hazards");

    // AMO of one hart, then another hart's whole-word store in the next cycle
    push_core(OP_AMOADD, 3, word, 64'd5);
    @(negedge clk);
    push_home_word(0, OP_WRITE, 3, word, 64'h0123_4567_89ab_cdef, 9);
    drain("AMO then store");
    push_core(OP_READ, 3, word, 0);
    drain("AMO then store read back");

    // SC of one hart, then another hart's store in the next cycle
    push_home_word(0, OP_LR, 3, word, 0, 9);
    drain("LR for SC then store");
    push_home_word(0, OP_SC, 3, word, 64'h5c5c_5c5c_5c5c_5c5c, 9);
    @(negedge clk);
    push_core(OP_WRITE, 3, word, 64'h0bad_f00d_0bad_f00d);
    drain("SC then store");
    push_core(OP_READ, 3, word, 0);

    // partial vector word, then a scalar load of it
    push_vl(1'b1, local_addr(1, 0, 0), 8, 64'h0f0f_0f0f_0f0f_0f0f, random_block());
    @(negedge clk);
    push_core(OP_READ, 3, local_addr(1, 3, 0), 0);
    drain("partial vector word then load");
  endtask

  task automatic test_model_counterexamples();
    logic [39:0] word;
    logic [39:0] other;
    word  = local_addr(2, 5, 0);
    other = local_addr(3, 5, 0);

    // An AMO, then another hart's LR of the word in the next cycle
    push_core(OP_AMOXOR, 3, word, 64'hffff_0000_ffff_0000);
    @(negedge clk);
    push_home_word(0, OP_LR, 3, word, 0, 9);
    drain("AMO then LR");

    // An AMO, then another hart's SC of the word in the next cycle; the SC
    // must read the AMO result (it fails here, as no LR came before it)
    push_core(OP_AMOADD, 3, word, 64'd3);
    @(negedge clk);
    push_home_word(0, OP_SC, 3, word, 64'h5555, 10);
    drain("AMO then SC");

    // A read-modify-write, then a request to another word of the bank two
    // cycles later, when the write back owns the port
    push_core(OP_WRITE, 1, word + 2, 64'h0000_0000_abcd_0000);
    wait_cycles(2);
    push_home_word(0, OP_READ, 3, other, 0, 9);
    drain("write back against a grant");

    // LR of one word, SC of another word of the bank fails, then SC of the
    // reserved word must fail too
    push_home_word(0, OP_LR, 3, word, 0, 9);
    push_home_word(0, OP_SC, 3, other, 64'h1, 9);
    push_home_word(0, OP_SC, 3, word, 64'h2, 9);
    drain("SC drops the reservation");
  endtask

  task automatic test_lr_sc_race();
    logic [39:0] word;
    int count_before;
    word = local_addr(4, 1, 0);
    for (int round = 0; round < 4; round++) begin
      push_core(OP_LR, 3, word, 0);
      push_home_word(2, OP_LR, 3, word, 0, 11);
      drain("race LR");
      count_before = sc_success_count;
      if (round[0]) begin
        push_core(OP_SC, 3, word, 64'(round));
        push_home_word(2, OP_SC, 3, word, 64'(100 + round), 11);
      end else begin
        push_home_word(2, OP_SC, 3, word, 64'(100 + round), 11);
        push_core(OP_SC, 3, word, 64'(round));
      end
      drain("race SC");
      check(sc_success_count - count_before == 1,
            "racing SCs of two partitions: not exactly one success");
    end
    // 32-bit LR/SC on the upper half
    push_core(OP_LR, 2, word + 4, 0);
    drain("narrow LR");
    push_core(OP_SC, 2, word + 4, 64'h7777_7777_0000_0000);
    push_core(OP_READ, 3, word, 0);
    drain("narrow SC");
  endtask

  task automatic test_vector_against_scalar();
    int count_before;
    count_before = vector_grants;
    wait_bound   = progress_bound();
    for (int i = 0; i < 40; i++) begin
      push_vl(chance(50), local_addr(pick(HOT_ROWS), pick(8), 0), 8, {64{1'b1}} ^ 64'(rand64()),
              random_block());
    end
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      if (core_q.size() < 2) push_core(OP_AMOADD, 3, local_addr(pick(HOT_ROWS), pick(8), 0), 1);
      for (int p = 0; p < PARTS; p++) begin
        if (home_q[p].size() < 2)
          push_home_word(p, chance(50) ? OP_WRITE : OP_AMOOR, 2, local_addr(
                         pick(HOT_ROWS), pick(8), 0), rand64(), p + 8);
      end
    end
    drain("vector against scalar");
    check(vector_grants - count_before == 40, "multi-bank vector requests not all granted");
  endtask

  task automatic test_window_faults();
    logic [39:0] ro_page;
    ro_page = TILE_BASE + 40'h1000;
    push_core(OP_WRITE, 3, ro_page, 64'h1);
    push_core(OP_READ, 3, ro_page, 0);
    push_core(OP_AMOADD, 3, DRAM_BASE, 64'h1);
    push_core(OP_LR, 3, CTRL_BASE, 0);
    push_core(OP_READ, 3, 40'h00_4000_0000, 0);
    push_core(OP_READ, 3, 40'h00_0300_0000, 0);
    push_core(OP_FETCH, 3, local_addr(0, 0, 0), 0);
    push_core(15, 3, local_addr(0, 0, 0), 0);
    drain("core window faults");
    // Remote refills one after another, with no other remote requester
    for (int i = 0; i < 3; i++) refill_q.push_back(DRAM_BASE + 40'(i * 64));
    drain("remote refills in a row");
    refill_q.push_back(local_addr(200, 0, 0));
    refill_q.push_back(CTRL_BASE);
    refill_q.push_back(40'h00_4000_0000);
    refill_q.push_back(local_addr(0, 0, 0));
    drain("refill faults");
    push_vl(1'b1, local_addr(63, 4, 0), 8, {64{1'b1}}, random_block());
    push_vl(1'b0, local_addr(63, 4, 0), 8, 0, 0);
    push_vl(1'b0, PEER_BASE, 4, 0, 0);
    push_vl(1'b0, local_addr(2047, 4, 0), 8, 0, 0);
    push_vl(1'b0, local_addr(0, 0, 0), 0, 0, 0);
    drain("vector local faults");
    push_vr(OP_READ, 3, CTRL_BASE, {64{1'b1}}, 0);
    push_vr(OP_READ, 6, 40'h00_4000_0000, {64{1'b1}}, 0);
    push_vr(OP_WRITE, 6, PEER_BASE + 40'h2_0000, {64{1'b1}}, random_block());
    push_vr(OP_WRITE, 6, PEER_BASE, {64{1'b1}}, random_block());
    drain("vector remote faults");
    push_home_word(3, OP_WRITE, 3, local_addr(0, 1, 0), 64'h3333, 12);
    push_home_word(3, OP_AMOADD, 3, local_addr(0, 1, 0), 64'h1, 12);
    push_home_word(3, OP_READ, 3, local_addr(0, 1, 0), 0, 12);
    push_home_word(2, OP_WRITE, 3, local_addr(200, 1, 0), 64'h2222, 13);
    push_home_word(2, OP_FETCH, 6, local_addr(0, 0, 0), 0, 13);
    push_home_word(0, 14, 3, local_addr(0, 1, 0), 0, 14);
    push_home_word(0, OP_READ, 3, PEER_BASE, 0, 14);
    push_home_word(0, OP_READ, 3, local_addr(0, 1, 0), 0, 14);
    drain("home window faults");
  endtask

  // Every partition keeps one bank busy; shares in bank cycles follow WEIGHT
  // An entry already shown as the next one stays, as in the NI queue
  task automatic cut_home_queue(int p);
    home_req_t shown;
    if (hnext_valid[p] && home_q[p].size() > 0) begin
      shown = home_q[p][0];
      home_q[p].delete();
      home_q[p].push_back(shown);
    end else begin
      home_q[p].delete();
    end
  endtask

  task automatic test_weighted_share();
    int  total;
    int  weight_sum;
    int  weight;
    int  index;
    real share;
    real expected;
    hrsp_space_percent = 100;
    for (int p = 0; p < PARTS; p++) home_cycles[p] = 0;
    index = 0;
    for (int i = 0; i < 4096; i++) begin
      @(negedge clk);
      for (int p = 0; p < PARTS; p++) begin
        if (home_q[p].size() < 2) begin
          index++;
          case (p)
            0: push_home_word(0, OP_AMOADD, 3, local_addr(index % HOT_ROWS, 0, 0), 64'd1, 8);
            1:
            push_home_word(1, OP_WRITE, 1, local_addr(index % HOT_ROWS, 0, 2), 64'(index) << 16, 9);
            default: push_home_word(p, OP_READ, 3, local_addr(index % HOT_ROWS, 0, 0), 0, 8 + p);
          endcase
        end
      end
    end
    for (int p = 0; p < PARTS; p++) cut_home_queue(p);
    drain("weighted share");
    hrsp_space_percent = 80;
    total = 0;
    weight_sum = 0;
    for (int p = 0; p < PARTS; p++) begin
      total += home_cycles[p];
      weight_sum += (ref_model.weight[p] == 0) ? 1 : int'(ref_model.weight[p]);
    end
    for (int p = 0; p < PARTS; p++) begin
      weight   = (ref_model.weight[p] == 0) ? 1 : int'(ref_model.weight[p]);
      share    = real'(home_cycles[p]) / real'(total);
      expected = real'(weight) / real'(weight_sum);
      $display("partition %0d: %0d bank cycles, share %0.3f, programmed %0.3f", p, home_cycles[p],
               share, expected);
      check(share >= expected * 0.95 && share <= expected * 1.05, $sformatf(
            "partition %0d bank share %0.3f against %0.3f", p, share, expected));
    end
  endtask

  // A stream of zero-mask vector writes from the own partition, granted
  // every cycle, while partition 2 keeps bank 6 taken ahead of partition 3
  task automatic test_zero_cost_stream();
    int served;
    hrsp_space_percent = 100;
    served = stat_home;
    for (int i = 0; i < 3000; i++) begin
      @(negedge clk);
      if (vl_q.size() < 2) push_vl(1'b1, local_addr(i % HOT_ROWS, 0, 0), 8, 64'h0, random_block());
      if (home_q[2].size() < 2)
        push_home_word(2, OP_READ, 3, local_addr(i % HOT_ROWS, 6, 0), 0, 10);
      if (home_q[3].size() < 2)
        push_home(3, OP_READ, 6, local_addr(i % HOT_ROWS, 0, 0), 0, 0, 11, 1'b1);
    end
    vl_q.delete();
    for (int p = 0; p < PARTS; p++) cut_home_queue(p);
    drain("zero-cost stream");
    hrsp_space_percent = 80;
    check(stat_home > served, "no home request served during the zero-cost stream");
  endtask

  // The own home queue loses its response space every other cycle, so the
  // first source of the order alternates between it and the vector port,
  // while partitions 0 and 2 place narrow writes on the banks of whichever
  // is not first at the time.
  task automatic test_withdrawing_head();
    int          served;
    int          writes_b;
    int          writes_a;
    int          offset;
    logic [39:0] row_a;
    logic [39:0] row_b;
    row_a = local_addr(3, 0, 0);
    row_b = local_addr(4, 0, 0);
    hrsp_space_percent = 100;
    hrsp_space_toggle[OWN_PART] = 1'b1;
    served = stat_home;
    writes_a = 0;
    writes_b = 0;
    for (int i = 0; i < 3000; i++) begin
      @(negedge clk);
      if (home_q[OWN_PART].size() < 2)
        push_home(OWN_PART, OP_READ, 5, row_a + 40'd32, 0, 0, 12, 1'b1);
      if (vl_q.size() < 2) push_vl(1'b0, row_b + 40'd16, 4, 0, 0);
      if (home_q[0].size() < 2) begin
        writes_b++;
        offset = 16 + 8 * (writes_b % 2);
        push_home_word(0, OP_WRITE, 2, row_b + 40'(offset), 64'(writes_b), 8);
      end
      if (home_q[2].size() < 2) begin
        writes_a++;
        offset = 56 - 8 * (writes_a % 2);
        push_home_word(2, OP_WRITE, 2, row_a + 40'(offset), 64'(writes_a) << 32, 10);
      end
      if (home_q[3].size() < 2) push_home(3, OP_READ, 6, row_a, 0, 0, 11, 1'b1);
    end
    vl_q.delete();
    for (int p = 0; p < PARTS; p++) cut_home_queue(p);
    hrsp_space_toggle[OWN_PART] = 1'b0;
    drain("withdrawing head");
    hrsp_space_percent = 80;
    check(stat_home > served, "no home request served while the head withdrew");
  endtask

  task automatic test_regulator();
    int start;
    int allowed;
    ref_model.port_rate[OWN_PART]   = 16'h0080;
    ref_model.port_burst[OWN_PART]  = 16'd8;
    ref_model.port_enable[OWN_PART] = 1'b1;
    apply_cfg();
    wait_cycles(4);
    regulator_on = 1'b1;
    local_words  = 0;
    start        = cycle;
    for (int i = 0; i < 600; i++) begin
      @(negedge clk);
      if (core_q.size() < 2) push_core(OP_READ, 3, random_local(3), 0);
      if (vl_q.size() < 2) push_vl(1'b0, local_addr(pick(HOT_ROWS), pick(8), 0), 1 + pick(8), 0, 0);
    end
    core_q.delete();
    vl_q.delete();
    drain("regulator");
    allowed = 8 + 8 + (cycle - start) / 2 + 16;
    check(local_words <= allowed, $sformatf(
          "tile port bucket passed %0d words, at most %0d allowed", local_words, allowed));
    check(local_words >= (cycle - start) / 2 - 16, $sformatf(
          "tile port bucket passed only %0d words in %0d cycles", local_words, cycle - start));
    regulator_on = 1'b0;
    ref_model.port_enable[OWN_PART] = 1'b0;
    apply_cfg();
    wait_cycles(4);
  endtask

  task automatic test_reset_in_traffic();
    logic [39:0] word;
    word = local_addr(63, 1, 0);
    push_core(OP_LR, 3, word, 0);
    drain("LR before reset");
    traffic_stop = 1'b0;
    fork
      random_traffic(SEED_AFTER_RESET, 300, 60, 40, 20);
    join_none
    wait_cycles(150);
    @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    traffic_stop = 1'b1;
    core_q.delete();
    refill_q.delete();
    vl_q.delete();
    vr_q.delete();
    ni_beats.delete();
    for (int p = 0; p < PARTS; p++) home_q[p].delete();
    exp_core.delete();
    exp_vl.delete();
    exp_refill.delete();
    exp_home.delete();
    exp_trace.delete();
    core_pend.delete();
    core_pend_id.delete();
    core_pend_at.delete();
    vl_pend.delete();
    vl_pend_at.delete();
    for (int i = 0; i < 4; i++) core_id_busy[i] = 1'b0;
    for (int i = 0; i < 16; i++) vr_id_busy[i] = 1'b0;
    refill_busy = 1'b0;
    ref_model.clear_reservations();
    wait_cycles(3);

    // Release, and present a request in the first cycle after it
    @(posedge clk);
    rst_n <= 1'b1;
    push_core(OP_WRITE, 3, local_addr(63, 2, 0), 64'h600d_cafe_0000_0001);
    @(negedge clk);
    push_core(OP_READ, 3, local_addr(63, 2, 0), 0);
    push_core(OP_SC, 3, word, 64'h1);
    drain("access after reset");
    init_memory();
  endtask

  task automatic final_readback();
    for (int row = 0; row <= HOT_ROWS; row++) push_vl(1'b0, local_addr(row, 0, 0), 8, 0, 0);
    push_vl(1'b0, local_addr(200, 0, 0), 8, 0, 0);
    push_vl(1'b0, local_addr(2047, 0, 0), 8, 0, 0);
    drain("final read back");
  endtask

  // ---------------------------------------------------------------- configuration
  task automatic setup_partitions();
    logic [27:0] tile_page;
    tile_page = TILE_BASE[39:12];
    ref_model = new(TILE);
    ref_model.tile_part[TILE] = OWN_PART;
    ref_model.win[OWN_PART][0] = '{base: tile_page, limit: tile_page, perm: 3'b111};
    ref_model.win[OWN_PART][1] = '{base: tile_page + 1, limit: tile_page + 1, perm: 3'b001};
    ref_model.win[OWN_PART][2] = '{base: tile_page + 2, limit: tile_page + 31, perm: 3'b011};
    ref_model.win[OWN_PART][3] = '{
        base: DRAM_BASE[39:12],
        limit: DRAM_BASE[39:12] + 63,
        perm: 3'b111
    };
    ref_model.win[OWN_PART][4] = '{
        base: CTRL_BASE[39:12],
        limit: CTRL_BASE[39:12] + 15,
        perm: 3'b011
    };
    ref_model.win[OWN_PART][5] = '{
        base: PEER_BASE[39:12],
        limit: PEER_BASE[39:12] + 31,
        perm: 3'b011
    };
    ref_model.win[0][0] = '{base: 28'h0, limit: 28'hfff_ffff, perm: 3'b111};
    ref_model.win[2][0] = '{base: tile_page, limit: tile_page, perm: 3'b011};
    ref_model.win[3][0] = '{base: tile_page, limit: tile_page, perm: 3'b001};
    // windows that start in the tile below or end in the tile above
    ref_model.win[2][1] = '{base: tile_page - 3, limit: tile_page + 4, perm: 3'b011};
    ref_model.win[3][1] = '{base: tile_page + 30, limit: tile_page + 40, perm: 3'b001};
    ref_model.weight[0] = 8'd1;
    ref_model.weight[1] = 8'd2;
    ref_model.weight[2] = 8'd0;
    ref_model.weight[3] = 8'd3;
  endtask

  // ---------------------------------------------------------------- sequence
  int phase_failed;

  task automatic phase(string name);
    $display("---- %s (cycle %0d, %0d passed, %0d failed)", name, cycle, passed, failed);
  endtask

  initial begin
    for (int p = 0; p < PARTS; p++) wait_home[p] = 0;
    setup_partitions();
    cfg   = ref_model.cfg_bus();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait_bound = progress_bound();

    phase("memory initialization");
    init_memory();
    phase("read-modify-write hazards");
    test_read_modify_write_hazards();
    phase("model counterexamples");
    test_model_counterexamples();
    phase("LR/SC race between partitions");
    test_lr_sc_race();
    phase("vector against scalar");
    test_vector_against_scalar();
    phase("window faults");
    test_window_faults();
    phase("random traffic, mixed");
    random_traffic(SEED_MIXED_TRAFFIC, 4000, 50, 30, 15);
    drain("random traffic, mixed");
    phase("random traffic, home heavy");
    hrsp_space_percent = 40;
    random_traffic(SEED_HOME_HEAVY, 4000, 20, 80, 10);
    drain("random traffic, home heavy");
    hrsp_space_percent = 80;
    phase("random traffic, vector heavy");
    tpreq_ready_percent = 30;
    random_traffic(SEED_VECTOR_HEAVY, 4000, 40, 30, 60);
    drain("random traffic, vector heavy");
    tpreq_ready_percent = 70;
    phase("weighted bank share");
    test_weighted_share();
    phase("bank arbitration, zero-cost stream");
    test_zero_cost_stream();
    phase("bank arbitration, withdrawing head");
    test_withdrawing_head();
    phase("tile port regulator");
    test_regulator();
    phase("reset in traffic");
    test_reset_in_traffic();
    phase("final read back");
    final_readback();

    $display(
        "local %0d, remote %0d, faults %0d, check only %0d, home %0d (%0d blocked), SC %0d won %0d lost, local-remote collisions %0d",
        stat_local, stat_remote, stat_fault, stat_check, stat_home, stat_home_blocked,
        sc_success_count, sc_fail_count, stat_collisions);
    $display("worst wait %0d cycles, bound %0d", wait_worst, progress_bound());
    $display("vector requests taken behind a waiting one %0d, core requests held between two %0d",
             stat_vl_second, stat_core_between);
    $display("%0d passed, %0d failed", passed, failed);
    check(stat_check > 0, "no check-only core request was sent");
    check(stat_vl_second > 0, "no vector local request waited in the second register");
    check(stat_core_between > 0, "no core request waited between two vector local requests");
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
