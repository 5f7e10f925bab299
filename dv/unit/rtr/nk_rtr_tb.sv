// ============================================================================
// nk_rtr_tb.sv : 4x4 mesh testbench of nk_rtr with edge nodes
// ============================================================================

module nk_rtr_tb;

  import nk_rtr_tb_pkg::*;

  localparam int W = FLIT_W;
  localparam int ROUTERS = MESH * MESH;
  localparam longint WATCHDOG_CYCLES = 400000;

  // ---------------------------------------------------------------- clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  always @(posedge clk) now <= now + 1;

  // ---------------------------------------------------------------- mesh nets
  wire [    4:0] r_in_valid        [ROUTERS];
  wire [5*W-1:0] r_in_flit         [ROUTERS];
  wire [    4:0] r_in_credit_valid [ROUTERS];
  wire [    9:0] r_in_credit_vc    [ROUTERS];
  wire [    4:0] r_out_valid       [ROUTERS];
  wire [5*W-1:0] r_out_flit        [ROUTERS];
  wire [    4:0] r_out_credit_valid[ROUTERS];
  wire [    9:0] r_out_credit_vc   [ROUTERS];

  wire           n_tx_valid        [  NODES];
  wire [  W-1:0] n_tx_flit         [  NODES];
  wire           n_tx_credit_valid [  NODES];
  wire [    1:0] n_tx_credit_vc    [  NODES];
  wire           n_rx_valid        [  NODES];
  wire [  W-1:0] n_rx_flit         [  NODES];
  wire           n_rx_credit_valid [  NODES];
  wire [    1:0] n_rx_credit_vc    [  NODES];

  // Ports with no node behind them; a flit there is a routing error
  wire [    4:0] tied_port         [ROUTERS];

  // ---------------------------------------------------------------- routers
  for (genvar r = 0; r < ROUTERS; r++) begin : g_rtr
    localparam int COL = r % MESH;
    localparam int ROW = r / MESH;

    nk_rtr u_rtr (
        .clk_i                 (clk),
        .rst_ni                (rst_n),
        .rtr_x_i               (3'(COL + 1)),
        .rtr_y_i               (2'(ROW)),
        .rtr_in_valid_i        (r_in_valid[r]),
        .rtr_in_flit_i         (r_in_flit[r]),
        .rtr_in_credit_valid_o (r_in_credit_valid[r]),
        .rtr_in_credit_vc_o    (r_in_credit_vc[r]),
        .rtr_out_valid_o       (r_out_valid[r]),
        .rtr_out_flit_o        (r_out_flit[r]),
        .rtr_out_credit_valid_i(r_out_credit_valid[r]),
        .rtr_out_credit_vc_i   (r_out_credit_vc[r])
    );

    for (genvar p = 0; p < 5; p++) begin : g_port
      // neighbour router and its facing port, or an attached node
      localparam int NB_R = (p == P_NORTH && ROW > 0)        ? r - MESH :
                            (p == P_SOUTH && ROW < MESH - 1) ? r + MESH :
                            (p == P_EAST && COL < MESH - 1)  ? r + 1 :
                            (p == P_WEST && COL > 0)         ? r - 1 : -1;
      localparam int NB_P = (p == P_NORTH) ? P_SOUTH : (p == P_SOUTH) ? P_NORTH :
                            (p == P_EAST) ? P_WEST : P_EAST;
      localparam int NODE = (p == P_LOCAL)                         ? r :
                            (p == P_WEST && COL == 0)              ? NODE_AXI + ROW :
                            (p == P_EAST && COL == MESH - 1 && ROW == 0) ? NODE_PART :
                            (p == P_EAST && COL == MESH - 1 && ROW == 1) ? NODE_LHM : -1;

      if (NB_R >= 0) begin : g_link
        assign r_in_valid[r][p]           = r_out_valid[NB_R][NB_P];
        assign r_in_flit[r][p*W+:W]       = r_out_flit[NB_R][NB_P*W+:W];
        assign r_out_credit_valid[r][p]   = r_in_credit_valid[NB_R][NB_P];
        assign r_out_credit_vc[r][p*2+:2] = r_in_credit_vc[NB_R][NB_P*2+:2];
        assign tied_port[r][p]            = 1'b0;
      end else if (NODE >= 0) begin : g_node
        assign r_in_valid[r][p]           = n_tx_valid[NODE];
        assign r_in_flit[r][p*W+:W]       = n_tx_flit[NODE];
        assign n_tx_credit_valid[NODE]    = r_in_credit_valid[r][p];
        assign n_tx_credit_vc[NODE]       = r_in_credit_vc[r][p*2+:2];
        assign n_rx_valid[NODE]           = r_out_valid[r][p];
        assign n_rx_flit[NODE]            = r_out_flit[r][p*W+:W];
        assign r_out_credit_valid[r][p]   = n_rx_credit_valid[NODE];
        assign r_out_credit_vc[r][p*2+:2] = n_rx_credit_vc[NODE];
        assign tied_port[r][p]            = 1'b0;
      end else begin : g_tie
        assign r_in_valid[r][p]           = 1'b0;
        assign r_in_flit[r][p*W+:W]       = '0;
        assign r_out_credit_valid[r][p]   = 1'b0;
        assign r_out_credit_vc[r][p*2+:2] = 2'b00;
        assign tied_port[r][p]            = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- nodes
  for (genvar n = 0; n < NODES; n++) begin : g_node
    nk_rtr_tb_node #(
        .NODE(n)
    ) u_node (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .tx_valid_o       (n_tx_valid[n]),
        .tx_flit_o        (n_tx_flit[n]),
        .tx_credit_valid_i(n_tx_credit_valid[n]),
        .tx_credit_vc_i   (n_tx_credit_vc[n]),
        .rx_valid_i       (n_rx_valid[n]),
        .rx_flit_i        (n_rx_flit[n]),
        .rx_credit_valid_o(n_rx_credit_valid[n]),
        .rx_credit_vc_o   (n_rx_credit_vc[n])
    );
  end

  // ---------------------------------------------------------------- link monitors
  // Routers leave every link quiet while reset is asserted and never use a
  // tied port. The east link of router (1,0) is watched by the stream tests.
  int watch_flits;
  longint watch_first;
  longint watch_last;

  always @(posedge clk) begin
    for (int r = 0; r < ROUTERS; r++) begin
      if (!rst_n && (r_out_valid[r] != 0 || r_in_credit_valid[r] != 0))
        sb.error($sformatf("router %0d drives its links while in reset", r));
      if ((r_out_valid[r] & tied_port[r]) != 0)
        sb.error($sformatf("router %0d used a tied port", r));
    end
    if (rst_n && r_out_valid[1][P_EAST]) begin
      if (watch_flits == 0) watch_first = now;
      watch_last = now;
      watch_flits++;
    end
  end

  // ---------------------------------------------------------------- test control
  int passed;
  int failed;

  task automatic apply_reset(int unsigned seed);
    cfg_seed = seed;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    sb.flush_in_flight();
    @(posedge clk);
    #0.25 rst_n = 1'b1;
  endtask

  task automatic set_traffic(bit inject, int unsigned rate_pm, int unsigned drain_pm,
                             int unsigned edge_pm, int unsigned len_mask, int unsigned vc_mask);
    cfg_inject    = inject;
    cfg_rate_pm   = rate_pm;
    cfg_drain_pm  = drain_pm;
    cfg_edge_pm   = edge_pm;
    cfg_len_mask  = len_mask;
    cfg_vc_mask   = vc_mask;
    cfg_queue_max = 4;
  endtask

  // Waits until every packet has arrived. A stall longer than the limit
  // with packets outstanding is a deadlock and fails the test.
  task automatic drain(string name, int stall_limit);
    longint mark = now;
    int seen = sb.flits_done;
    while (sb.outstanding() != 0 && now - mark < longint'(stall_limit)) begin
      @(posedge clk);
      if (sb.flits_done != seen) begin
        seen = sb.flits_done;
        mark = now;
      end
    end
    if (sb.outstanding() != 0) sb.error($sformatf("%s: %0d packets stuck", name, sb.outstanding()));
    repeat (10) @(posedge clk);
  endtask

  task automatic finish_test(string name);
    string stats;
    stats = $sformatf(
        "%0d packets, %0d flits, latency up to %0d, age up to %0d",
        sb.packets_done,
        sb.flits_done,
        sb.max_latency,
        sb.max_age
    );
    if (sb.errors == 0 && sb.packets_done > 0) begin
      passed++;
      $display("PASS %-28s %s", name, stats);
    end else begin
      failed++;
      if (sb.packets_done == 0) $display("ERROR %s delivered no packets", name);
      $display("FAIL %-28s %0d errors, %s", name, sb.errors, stats);
    end
    sb.clear();
  endtask

  // ---------------------------------------------------------------- latency
  // One single-flit packet at a time between every ordered pair of nodes,
  // on a VC that rotates with the pair.
  task automatic test_latency();
    int pair = 0;
    sb.clear();
    set_traffic(0, 0, 1000, 0, 32'b0001, 32'b1111);
    apply_reset(32'h1a7e_0001);
    repeat (2) @(posedge clk);
    sb.exact_latency = 1;
    for (int s = 0; s < NODES; s++) begin
      for (int d = 0; d < NODES; d++) begin
        longint start;
        if (s == d) continue;
        directed[s].push_back(pack_directed(d, pair % VCS, 1));
        pair++;
        start = now;
        while (sb.packets_done < pair && now - start < 200) @(posedge clk);
        if (sb.packets_done < pair)
          sb.error($sformatf("latency: %s to %s never arrived", node_name(s), node_name(d)));
        repeat (2) @(posedge clk);
      end
    end
    finish_test("latency_all_pairs");
  endtask

  // ---------------------------------------------------------------- throughput
  // A stream of five-flit packets from tile(0,0) to tile(3,3) on one VC.
  // With the sinks draining every cycle, every flit must follow the one
  // before it by exactly one cycle on the watched link and at the sink.
  task automatic test_stream(int vcid);
    string name = $sformatf("stream_rate_vc%0d", vcid);
    int flits = 0;
    sb.clear();
    set_traffic(0, 0, 1000, 0, 32'b1000, 32'b1111);
    apply_reset(32'h5742_0000 + vcid);
    @(posedge clk);
    watch_flits = 0;
    for (int k = 0; k < 40; k++) begin
      directed[0].push_back(pack_directed(15, vcid, 5));
      flits += 5;
    end
    while (sb.packets_sent == 0) @(posedge clk);
    drain(name, 500);
    if (sb.arrivals[15] != flits)
      sb.error($sformatf("%s: %0d of %0d flits arrived", name, sb.arrivals[15], flits));
    else if (sb.last_arrival[15] - sb.first_arrival[15] + 1 != longint'(flits))
      sb.error($sformatf("%s: gaps at the sink", name));
    if (watch_flits != flits || watch_last - watch_first + 1 != longint'(flits))
      sb.error($sformatf("%s: gaps on link (1,0) east", name));
    finish_test(name);
  endtask

  // ---------------------------------------------------------------- age and wormhole hold
  // tile(0,0) and tile(2,0) send a five-flit packet each to tile(1,0) on
  // one VC in the same cycle. The loser waits at the front of its VC until
  // the winner's tail has left, five cycles, and must carry age 5.
  task automatic test_age();
    string name = "age_accumulation";
    sb.clear();
    set_traffic(0, 0, 1000, 0, 32'b1000, 32'b1111);
    apply_reset(32'h0a9e_0005);
    @(posedge clk);
    sb.exact_age = 1;
    directed[0].push_back(pack_directed(1, 0, 5));
    directed[2].push_back(pack_directed(1, 0, 5));
    while (sb.packets_sent < 2) @(posedge clk);
    drain(name, 200);
    if (sb.head_ages.size() != 2 || sb.head_ages[0] != 0 || sb.head_ages[1] != 5)
      sb.error($sformatf("%s: head ages %p, expected '{0, 5}", name, sb.head_ages));
    finish_test(name);
  endtask

  // ---------------------------------------------------------------- vnet independence
  // tile(1,1) stops draining the request vnet, so requests back up across
  // the mesh. Responses to the same tile must still all arrive.
  task automatic test_vnet_bypass();
    string  name = "responses_pass_requests";
    longint start;
    sb.clear();
    set_traffic(0, 0, 1000, 0, 32'b1000, 32'b1111);
    apply_reset(32'h0b1c_0002);
    cfg_block_node = 5;
    cfg_block_vc_mask = 32'b0011;
    @(posedge clk);
    for (int s = 0; s < NODES; s++) begin
      if (s == 5) continue;
      for (int k = 0; k < 3; k++) directed[s].push_back(pack_directed(5, (s + k) % 2, 5));
    end
    repeat (300) @(posedge clk);
    for (int s = 0; s < NODES; s++) begin
      if (s == 5) continue;
      for (int k = 0; k < 2; k++) directed[s].push_back(pack_directed(5, 2 + (s + k) % 2, 3));
    end
    while (sb.packets_sent < 5 * (NODES - 1)) @(posedge clk);
    start = now;
    while (sb.outstanding_on_vnet(1) != 0 && now - start < 2000) @(posedge clk);
    if (sb.outstanding_on_vnet(1) != 0)
      sb.error($sformatf("%s: responses stuck behind requests", name));
    if (sb.outstanding_on_vnet(0) == 0) sb.error($sformatf("%s: requests never held", name));
    cfg_block_node = -1;
    drain(name, 3000);
    finish_test(name);
  endtask

  // ---------------------------------------------------------------- random traffic
  task automatic test_random(string name, int unsigned seed, int cycles, int unsigned rate_pm,
                             int unsigned drain_pm, int unsigned edge_pm);
    sb.clear();
    set_traffic(1, rate_pm, drain_pm, edge_pm, 32'b1111, 32'b1111);
    apply_reset(seed);
    repeat (cycles) @(posedge clk);
    cfg_inject = 0;
    drain(name, 3000);
    finish_test(name);
  endtask

  // ---------------------------------------------------------------- reset under traffic
  // Reset lands in the middle of a cycle of heavy traffic. While it is
  // asserted the nodes drive random flits, which must vanish. Every node puts
  // a new packet on its link in the first cycle after the release.
  task automatic test_reset_mid_traffic();
    string  name = "reset_mid_traffic";
    longint release_cycle;
    sb.clear();
    set_traffic(1, 300, 500, 100, 32'b1111, 32'b1111);
    apply_reset(32'h4e57_0001);
    repeat (777) @(posedge clk);
    #0.6 rst_n = 1'b0;
    cfg_garbage = 1;
    sb.flush_in_flight();
    repeat (4) @(posedge clk);
    cfg_garbage = 0;
    cfg_prime   = 1;
    #0.25 rst_n = 1'b1;
    release_cycle = now;
    @(posedge clk);
    cfg_prime = 0;
    repeat (1500) @(posedge clk);
    cfg_inject = 0;
    drain(name, 3000);
    if (!sb.injections.exists(release_cycle) || sb.injections[release_cycle] != NODES)
      sb.error($sformatf(
               "%s: %0d of %0d nodes injected in the first cycle after reset",
               name,
               sb.injections.exists(
                   release_cycle
               ) ? sb.injections[release_cycle] : 0,
               NODES
               ));
    finish_test(name);
  endtask

  // ---------------------------------------------------------------- sequence
  initial begin
    passed = 0;
    failed = 0;
    cfg_garbage = 0;
    cfg_prime = 0;
    fork
      begin
        test_latency();
        for (int v = 0; v < VCS; v++) test_stream(v);
        test_age();
        test_vnet_bypass();
        test_random("uniform_light", 32'h0001_1197, 4000, 40, 1000, 0);
        test_random("uniform_heavy", 32'h0002_4ea7, 4000, 250, 700, 0);
        test_random("slow_sinks", 32'h0003_5105, 4000, 300, 150, 0);
        test_random("edge_hotspot", 32'h0004_ed9e, 4000, 200, 400, 600);
        test_random("saturated", 32'h0005_5a70, 3000, 1000, 1000, 0);
        test_reset_mid_traffic();
      end
      begin
        wait (now >= WATCHDOG_CYCLES);
        $display("ERROR cycle watchdog expired at %0d cycles", now);
        failed++;
      end
    join_any
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "nk_rtr_tb failed");
    $finish;
  end

endmodule
