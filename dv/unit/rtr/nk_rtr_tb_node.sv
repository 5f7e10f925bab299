// ============================================================================
// nk_rtr_tb_node.sv : mesh testbench endpoint, packet source and sink
// ============================================================================

module nk_rtr_tb_node #(
    parameter int NODE = 0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic         tx_valid_o,
    output logic [142:0] tx_flit_o,
    input  logic         tx_credit_valid_i,
    input  logic [  1:0] tx_credit_vc_i,
    input  logic         rx_valid_i,
    input  logic [142:0] rx_flit_i,
    output logic         rx_credit_valid_o,
    output logic [  1:0] rx_credit_vc_o
);

  import nk_rtr_tb_pkg::*;

  rtr_rng    rng;
  rtr_packet queue     [VCS] [$];
  int        next_index[VCS];
  int        tx_credit [VCS];
  int        rx_fill   [VCS];
  bit        rst_seen;
  int        rate_pm;

  // ---------------------------------------------------------------- state
  function automatic void reset_state();
    for (int v = 0; v < VCS; v++) begin
      queue[v].delete();
      next_index[v] = 0;
      tx_credit[v] = VC_DEPTH;
      rx_fill[v] = 0;
    end
    rng = new(cfg_seed ^ (32'h9e37_79b9 * (NODE + 1)));
    rate_pm = int'(cfg_rate_pm) * (50 + rng.below(101)) / 100;
  endfunction

  // ---------------------------------------------------------------- packet choice
  function automatic int pick_dst();
    int dst;
    if (cfg_edge_pm != 0 && rng.below(1000) < int'(cfg_edge_pm)) begin
      dst = NODE_AXI + rng.below(NODES - NODE_AXI);
    end else begin
      dst = rng.below(NODES);
    end
    if (dst == NODE) dst = (dst + 1 + rng.below(NODES - 1)) % NODES;
    return dst;
  endfunction

  function automatic int pick_len();
    int lens[4] = '{1, 2, 3, 5};
    int len;
    do len = rng.below(4); while (((cfg_len_mask >> len) & 1) == 0);
    return lens[len];
  endfunction

  function automatic int pick_vc();
    int vc;
    do vc = rng.below(VCS); while (((cfg_vc_mask >> vc) & 1) == 0);
    return vc;
  endfunction

  // ---------------------------------------------------------------- transmit
  // Sends one flit of a packet whose VC has a credit, choosing at random
  // among the VCs so that packets interleave on the link.
  task automatic send_one(input longint on_link, output bit sent, output bit [142:0] flit);
    int eligible[$];
    int v;
    rtr_packet p;
    sent = 0;
    flit = '0;
    for (int k = 0; k < VCS; k++) begin
      if (queue[k].size() != 0 && tx_credit[k] > 0) eligible.push_back(k);
    end
    if (eligible.size() == 0) return;
    v = eligible[rng.below(eligible.size())];
    p = queue[v][0];
    flit = p.flit(next_index[v]);
    if (next_index[v] == 0) sb.injected(p, on_link);
    tx_credit[v]--;
    next_index[v]++;
    if (next_index[v] == p.len) begin
      void'(queue[v].pop_front());
      next_index[v] = 0;
    end
    sent = 1;
  endtask

  // ---------------------------------------------------------------- one cycle
  task automatic cycle_step();
    bit sent;
    bit [142:0] flit;
    int drained;

    // credits for the router input
    if (tx_credit_valid_i) begin
      tx_credit[tx_credit_vc_i]++;
      if (tx_credit[tx_credit_vc_i] > VC_DEPTH)
        sb.error($sformatf("%s: excess credit on vc %0d", node_name(NODE), tx_credit_vc_i));
    end

    // new packets
    while (directed[NODE].size() != 0) begin
      int d, vc;
      d  = directed[NODE].pop_front();
      vc = (d >> 8) & 32'hff;
      queue[vc].push_back(sb.create(NODE, d & 32'hff, vc, d >> 16, rng));
    end
    if (cfg_inject && rng.below(1000) < rate_pm) begin
      int vc;
      vc = pick_vc();
      if (queue[vc].size() < cfg_queue_max)
        queue[vc].push_back(sb.create(NODE, pick_dst(), vc, pick_len(), rng));
    end

    send_one(now + 1, sent, flit);
    tx_valid_o <= sent;
    tx_flit_o  <= flit;

    // sink drain, one flit per cycle at most
    drained = -1;
    if (rng.below(1000) < int'(cfg_drain_pm)) begin
      int full[$];
      for (int k = 0; k < VCS; k++) begin
        if (rx_fill[k] != 0 && !(NODE == cfg_block_node && cfg_block_vc_mask[k])) full.push_back(k);
      end
      if (full.size() != 0) begin
        drained = full[rng.below(full.size())];
        rx_fill[drained]--;
      end
    end
    rx_credit_valid_o <= (drained >= 0);
    rx_credit_vc_o    <= (drained >= 0) ? 2'(drained) : 2'd0;

    // sink arrival
    if (rx_valid_i) begin
      int vc;
      vc = 32'({rx_flit_i[VNET_BIT], rx_flit_i[VC_BIT]});
      if (rx_fill[vc] == VC_DEPTH)
        sb.error($sformatf("%s: flit on vc %0d with no buffer space", node_name(NODE), vc));
      else rx_fill[vc]++;
      sb.arrived(NODE, rx_flit_i, now);
    end
  endtask

  // ---------------------------------------------------------------- process
  // While reset is asserted the node may drive random flits that the router
  // must ignore. When reset is released it may put a flit on the link before
  // the next clock edge, so that the router sees traffic in its first cycle.
  initial begin
    tx_valid_o = 0;
    tx_flit_o = '0;
    rx_credit_valid_o = 0;
    rx_credit_vc_o = '0;
    rst_seen = 0;
    reset_state();
    forever begin
      @(posedge clk_i or negedge rst_ni or posedge rst_ni);
      if (!rst_ni) begin
        if (!rst_seen) reset_state();
        rst_seen = 1;
        if (cfg_garbage) begin
          bit [142:0] junk;
          junk = 143'({rng.next(), rng.next(), rng.next(), rng.next(), rng.next()});
          junk[UID_LSB+:32] = GARBAGE_UID | NODE;
          tx_valid_o <= rng.next() [0];
          tx_flit_o <= junk;
          rx_credit_valid_o <= rng.next() [0];
          rx_credit_vc_o <= rng.next() [1:0];
        end else begin
          tx_valid_o <= 0;
          rx_credit_valid_o <= 0;
          rx_credit_vc_o <= '0;
        end
      end else if (rst_seen) begin
        rst_seen = 0;
        reset_state();
        tx_valid_o <= 0;
        rx_credit_valid_o <= 0;
        rx_credit_vc_o <= '0;
        if (cfg_prime) begin
          bit sent;
          bit [142:0] flit;
          int vc;
          vc = pick_vc();
          queue[vc].push_back(sb.create(NODE, pick_dst(), vc, pick_len(), rng));
          send_one(now, sent, flit);
          tx_valid_o <= sent;
          tx_flit_o  <= flit;
        end
      end else begin
        cycle_step();
      end
    end
  end

endmodule
