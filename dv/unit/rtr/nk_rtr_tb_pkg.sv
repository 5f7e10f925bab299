// ============================================================================
// nk_rtr_tb_pkg.sv : mesh testbench node map, route model, scoreboard
// ============================================================================

package nk_rtr_tb_pkg;

  // ---------------------------------------------------------------- link format
  localparam int FLIT_W = 143;
  localparam int PAYLOAD_W = 128;
  localparam int TYPE_LSB = 128;
  localparam int VNET_BIT = 130;
  localparam int VC_BIT = 131;
  localparam int DSTX_LSB = 132;
  localparam int DSTY_LSB = 135;
  localparam int AGE_LSB = 137;
  localparam int AGE_MAX = 63;
  localparam int VCS = 4;
  localparam int VC_DEPTH = 4;
  localparam int MAX_LEN = 5;

  localparam int FT_HEAD = 0;
  localparam int FT_BODY = 1;
  localparam int FT_TAIL = 2;
  localparam int FT_SINGLE = 3;

  // Router port codes
  localparam int P_LOCAL = 0;
  localparam int P_NORTH = 1;
  localparam int P_EAST = 2;
  localparam int P_SOUTH = 3;
  localparam int P_WEST = 4;

  // Cycles of one unloaded hop: two router stages and the link
  localparam int HOP_CYCLES = 3;

  // ---------------------------------------------------------------- node map
  // Nodes 0 to 15 are tiles (4 * row + column), 16 to 19 the nk_axi port of
  // rows 0 to 3, 20 nk_part and 21 nk_lhm.
  localparam int MESH = 4;
  localparam int TILES = 16;
  localparam int NODE_AXI = 16;
  localparam int NODE_PART = 20;
  localparam int NODE_LHM = 21;
  localparam int NODES = 22;

  // Payload of every flit: packet id, flit index, then random data
  localparam int UID_LSB = 0;
  localparam int INDEX_LSB = 32;
  localparam bit [31:0] GARBAGE_UID = 32'hdead_0000;

  function automatic int node_x(int node);
    if (node < TILES) return node % MESH + 1;
    if (node < NODE_PART) return 0;
    return 5;
  endfunction

  function automatic int node_y(int node);
    if (node < TILES) return node / MESH;
    if (node < NODE_PART) return node - NODE_AXI;
    return (node == NODE_PART) ? 0 : 1;
  endfunction

  function automatic string node_name(int node);
    if (node < TILES) return $sformatf("tile(%0d,%0d)", node % MESH, node / MESH);
    if (node < NODE_PART) return $sformatf("axi(row %0d)", node - NODE_AXI);
    return (node == NODE_PART) ? "part" : "lhm";
  endfunction

  // ---------------------------------------------------------------- route model
  // Walks the XY rule router by router in column numbers and returns the
  // number of routers a packet passes from src to dst, or -1 if it leaves
  // the mesh anywhere but at dst.
  function automatic int routers_on_path(int src, int dst);
    int col, row, dcol, drow, count, exit_node;
    if (src < TILES) begin
      col = src % MESH;
      row = src / MESH;
    end else if (src < NODE_PART) begin
      col = 0;
      row = src - NODE_AXI;
    end else begin
      col = MESH - 1;
      row = (src == NODE_PART) ? 0 : 1;
    end
    drow = node_y(dst);
    if (node_x(dst) == 0) dcol = 0;
    else if (node_x(dst) == 5) dcol = MESH - 1;
    else dcol = node_x(dst) - 1;
    count = 0;
    while (count < 2 * MESH + 2) begin
      count++;
      if (dcol > col) col++;
      else if (dcol < col) col--;
      else if (drow > row) row++;
      else if (drow < row) row--;
      else begin
        if (node_x(dst) == 5) exit_node = (row == 0) ? NODE_PART : (row == 1) ? NODE_LHM : -1;
        else if (node_x(dst) == 0) exit_node = NODE_AXI + row;
        else exit_node = row * MESH + col;
        return (exit_node == dst) ? count : -1;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------- random numbers
  class rtr_rng;
    bit [31:0] state;

    function new(bit [31:0] seed);
      state = (seed == 0) ? 32'h1 : seed;
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int below(int limit);
      return int'(next() % limit);
    endfunction
  endclass

  // ---------------------------------------------------------------- packet
  class rtr_packet;
    int             uid;
    int             src;
    int             dst;
    int             vcid;
    int             len;
    int             seq;
    longint         inject_cycle;
    bit     [127:0] data         [MAX_LEN];

    function bit [FLIT_W-1:0] flit(int index);
      bit [FLIT_W-1:0] f;
      f = '0;
      f[PAYLOAD_W-1:0] = data[index];
      if (len == 1) f[TYPE_LSB+:2] = 2'(FT_SINGLE);
      else if (index == 0) f[TYPE_LSB+:2] = 2'(FT_HEAD);
      else if (index == len - 1) f[TYPE_LSB+:2] = 2'(FT_TAIL);
      else f[TYPE_LSB+:2] = 2'(FT_BODY);
      f[VNET_BIT] = vcid[1];
      f[VC_BIT] = vcid[0];
      f[DSTX_LSB+:3] = 3'(node_x(dst));
      f[DSTY_LSB+:2] = 2'(node_y(dst));
      return f;
    endfunction
  endclass

  // ---------------------------------------------------------------- scoreboard
  class rtr_scoreboard;
    rtr_packet pending[int];
    bit        delivered[int];
    int        send_seq[int];
    int        recv_seq[int];
    int        open_uid[int];
    int        open_index[int];
    int        next_uid;
    int        errors;
    int        packets_sent;
    int        packets_done;
    int        flits_done;
    longint    last_progress;
    bit        exact_latency;
    bit        exact_age;
    int        head_ages           [$];
    int        max_latency;
    int        max_age;
    longint    first_arrival[int];
    longint    last_arrival[int];
    int        arrivals[int];
    int        injections[longint];

    function new();
      next_uid = 1;
      clear();
    endfunction

    function void clear();
      pending.delete();
      delivered.delete();
      send_seq.delete();
      recv_seq.delete();
      open_uid.delete();
      open_index.delete();
      first_arrival.delete();
      last_arrival.delete();
      arrivals.delete();
      injections.delete();
      errors = 0;
      packets_sent = 0;
      packets_done = 0;
      flits_done = 0;
      last_progress = 0;
      exact_latency = 0;
      exact_age = 0;
      head_ages.delete();
      max_latency = 0;
      max_age = 0;
    endfunction

    // Packets in flight when reset is asserted are lost by design.
    function void flush_in_flight();
      pending.delete();
      open_uid.delete();
      open_index.delete();
      send_seq.delete();
      recv_seq.delete();
    endfunction

    function void error(string msg);
      errors++;
      if (errors <= 20) $display("[%0t] ERROR %s", $time, msg);
    endfunction

    function rtr_packet create(int src, int dst, int vcid, int len, rtr_rng rng);
      rtr_packet p = new();
      int key = (src * NODES + dst) * VCS + vcid;
      p.uid  = next_uid++;
      p.src  = src;
      p.dst  = dst;
      p.vcid = vcid;
      p.len  = len;
      if (!send_seq.exists(key)) send_seq[key] = 0;
      p.seq = send_seq[key]++;
      p.inject_cycle = -1;
      for (int i = 0; i < MAX_LEN; i++) begin
        p.data[i] = {rng.next(), rng.next(), rng.next(), rng.next()};
        p.data[i][UID_LSB+:32] = p.uid;
        p.data[i][INDEX_LSB+:8] = 8'(i);
      end
      pending[p.uid] = p;
      packets_sent++;
      return p;
    endfunction

    function void injected(rtr_packet p, longint cycle);
      p.inject_cycle = cycle;
      if (!injections.exists(cycle)) injections[cycle] = 0;
      injections[cycle]++;
    endfunction

    function void complete(int uid, longint cycle);
      pending.delete(uid);
      delivered[uid] = 1;
      packets_done++;
      last_progress = cycle;
    endfunction

    function void arrived(int node, bit [FLIT_W-1:0] f, longint cycle);
      int        ftype = 32'(f[TYPE_LSB+:2]);
      int        vcid = 32'({f[VNET_BIT], f[VC_BIT]});
      int        key = node * VCS + vcid;
      int        uid = f[UID_LSB+:32];
      int        index = 32'(f[INDEX_LSB+:8]);
      int        age = 32'(f[AGE_LSB+:6]);
      string     at;
      rtr_packet p;

      at = $sformatf("%s vc %0d", node_name(node), vcid);
      flits_done++;
      last_progress = cycle;
      if (!first_arrival.exists(node)) begin
        first_arrival[node] = cycle;
        arrivals[node] = 0;
      end
      last_arrival[node] = cycle;
      arrivals[node]++;
      if (!open_uid.exists(key)) open_uid[key] = 0;

      if (ftype == FT_HEAD || ftype == FT_SINGLE) begin
        int okey, lat, hops, waited;
        string pair;

        if (open_uid[key] != 0) begin
          error($sformatf("%s: head of %0d inside packet %0d", at, uid, open_uid[key]));
          open_uid[key] = 0;
        end
        if (!pending.exists(uid)) begin
          if (delivered.exists(uid)) error($sformatf("%s: packet %0d delivered twice", at, uid));
          else error($sformatf("%s: unknown packet %0h", at, uid));
          return;
        end

        // head fields
        p = pending[uid];
        pair = $sformatf("%s to %s vc %0d", node_name(p.src), node_name(p.dst), p.vcid);
        if (p.dst != node) error($sformatf("packet %0d (%s) arrived at %s", uid, pair, at));
        if (p.vcid != vcid) error($sformatf("packet %0d (%s) arrived on %s", uid, pair, at));
        if (index != 0) error($sformatf("packet %0d starts with flit %0d", uid, index));
        if (ftype != ((p.len == 1) ? FT_SINGLE : FT_HEAD))
          error($sformatf("packet %0d of %0d flits starts with type %0d", uid, p.len, ftype));
        if (f[DSTX_LSB+:3] != 3'(node_x(p.dst)) || f[DSTY_LSB+:2] != 2'(node_y(p.dst)))
          error($sformatf("packet %0d destination field changed", uid));
        if (f[PAYLOAD_W-1:0] != p.data[0])
          error($sformatf("packet %0d flit 0 payload corrupted", uid));

        // order per source, destination and VC
        okey = (p.src * NODES + p.dst) * VCS + p.vcid;
        if (!recv_seq.exists(okey)) recv_seq[okey] = 0;
        if (recv_seq[okey] != p.seq) error($sformatf("%s: packet %0d out of order", pair, uid));
        recv_seq[okey] = p.seq + 1;

        // latency and age
        hops = routers_on_path(p.src, p.dst);
        lat = int'(cycle - p.inject_cycle);
        waited = lat - HOP_CYCLES * hops;
        if (p.inject_cycle < 0) error($sformatf("packet %0d arrived before injection", uid));
        else if (hops < 0) error($sformatf("%s: route model finds no path", pair));
        else begin
          if (waited < 0) error($sformatf("%s: %0d cycles over %0d routers", pair, lat, hops));
          if (exact_latency && waited != 0) error($sformatf("%s: unloaded latency %0d", pair, lat));
          if (age > waited)
            error($sformatf("%s: age %0d above %0d cycles waited", pair, age, waited));

          // With no head queued behind another flit of its VC, every cycle
          // beyond the unloaded latency is a cycle waited at the front.
          if (exact_age && age != ((waited > AGE_MAX) ? AGE_MAX : waited))
            error($sformatf("%s: waited %0d cycles and aged to %0d", pair, waited, age));
          if (exact_latency && age != 0)
            error($sformatf("%s: unloaded packet aged to %0d", pair, age));
          head_ages.push_back(age);
          if (lat > max_latency) max_latency = lat;
          if (age > max_age) max_age = age;
        end

        if (p.len == 1) complete(uid, cycle);
        else begin
          open_uid[key]   = uid;
          open_index[key] = 1;
        end
      end else begin
        int expect_index;

        if (open_uid[key] == 0) begin
          error($sformatf("%s: flit %0d of %0h without a head", at, index, uid));
          return;
        end
        p = pending[open_uid[key]];
        expect_index = open_index[key];
        if (uid != p.uid) error($sformatf("%s: flit of %0d inside packet %0d", at, uid, p.uid));
        if (index != expect_index)
          error($sformatf("packet %0d: flit %0d arrived, expected %0d", p.uid, index, expect_index
                ));
        if (ftype != ((expect_index == p.len - 1) ? FT_TAIL : FT_BODY))
          error($sformatf("packet %0d flit %0d has type %0d", p.uid, expect_index, ftype));
        if (f[PAYLOAD_W-1:0] != p.data[expect_index])
          error($sformatf("packet %0d flit %0d payload corrupted", p.uid, expect_index));
        if (f[FLIT_W-1:TYPE_LSB] != 15'(p.flit(expect_index) >> TYPE_LSB))
          error($sformatf("packet %0d flit %0d sideband changed", p.uid, expect_index));
        open_index[key]++;
        if (open_index[key] >= p.len) begin
          complete(p.uid, cycle);
          open_uid[key] = 0;
        end
      end
    endfunction

    function int outstanding();
      return pending.num();
    endfunction

    function int outstanding_on_vnet(int vnet);
      int count = 0;
      foreach (pending[uid]) if (pending[uid].vcid / 2 == vnet) count++;
      return count;
    endfunction
  endclass

  // ---------------------------------------------------------------- shared test state
  longint now;
  rtr_scoreboard sb = new();

  // Traffic settings read by every node each cycle
  bit cfg_inject;
  int unsigned cfg_rate_pm;
  int unsigned cfg_drain_pm;
  int unsigned cfg_edge_pm;
  int unsigned cfg_len_mask;
  int unsigned cfg_vc_mask;
  int unsigned cfg_seed;
  int cfg_queue_max;
  bit cfg_garbage;
  bit cfg_prime;

  // One sink that stops draining the VCs of a mask
  int cfg_block_node = -1;
  int unsigned cfg_block_vc_mask;

  // Directed packets per node, {len, vcid, dst} in bytes 2, 1 and 0
  int directed[NODES][$];

  function automatic int pack_directed(int dst, int vcid, int len);
    return (len << 16) | (vcid << 8) | dst;
  endfunction

endpackage
