// ============================================================================
// nk_axi_tb.sv : nk_axi testbench with random AXI slave and scoreboard
// ============================================================================


module nk_axi_tb;

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  // ==========================================================================
  // Test constants
  // ==========================================================================

  localparam int ROWS = 4;
  localparam int COLS = 4;
  localparam int SOURCES = ROWS * COLS;
  localparam int TAGS = 16;
  localparam int IDS = 64;
  localparam int WATCHDOG = 200000;
  localparam int STALL = 20000;

  // Address regions, each split per source at bit 16
  localparam logic [39:0] REGION_PRIVATE = 40'h00_9000_0000;
  localparam logic [39:0] REGION_ERROR = 40'h00_a000_0000;
  localparam logic [39:0] REGION_SHARED = 40'h00_b000_0000;
  localparam logic [39:0] REGION_CLOSED = 40'h00_c000_0000;
  localparam logic [39:0] REGION_RDONLY = 40'h00_d000_0000;
  localparam logic [39:0] REGION_LOW = 40'h00_1000_0000;

  // Named seeds, one per scenario
  localparam int unsigned SEED_MIXED = 32'h6d69_7865;
  localparam int unsigned SEED_IDS = 32'h6964_7321;
  localparam int unsigned SEED_QUOTA = 32'h7175_6f74;
  localparam int unsigned SEED_HAZARD = 32'h6861_7a64;
  localparam int unsigned SEED_ERRORS = 32'h6572_7273;
  localparam int unsigned SEED_FAIRNESS = 32'h6661_6972;
  localparam int unsigned SEED_RESET = 32'h7273_7421;
  localparam int unsigned SEED_STREAM = 32'h7374_726d;

  // ==========================================================================
  // Clock, reset and the design
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [      NK_CFG_W-1:0] cfg;
  logic [          ROWS-1:0] in_flit_valid;
  logic [ROWS*NK_FLIT_W-1:0] in_flit;
  logic [          ROWS-1:0] in_credit_valid;
  logic [ROWS*NK_VCID_W-1:0] in_credit_vc;
  logic [          ROWS-1:0] out_flit_valid;
  logic [ROWS*NK_FLIT_W-1:0] out_flit;
  logic [          ROWS-1:0] out_credit_valid;
  logic [ROWS*NK_VCID_W-1:0] out_credit_vc;

  logic [               5:0] awid;
  logic [              39:0] awaddr;
  logic [               7:0] awlen;
  logic [               2:0] awsize;
  logic [               1:0] awburst;
  logic                      awlock;
  logic [               3:0] awcache;
  logic [               2:0] awprot;
  logic [               3:0] awqos;
  logic                      awvalid;
  logic                      awready;
  logic [             255:0] wdata;
  logic [              31:0] wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  logic [               5:0] bid;
  logic [               1:0] bresp;
  logic                      bvalid;
  logic                      bready;
  logic [               5:0] arid;
  logic [              39:0] araddr;
  logic [               7:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic                      arlock;
  logic [               3:0] arcache;
  logic [               2:0] arprot;
  logic [               3:0] arqos;
  logic                      arvalid;
  logic                      arready;
  logic [               5:0] rid;
  logic [             255:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;
  logic                      rvalid;
  logic                      rready;
  logic                      err_valid;
  logic                      err_ready;
  logic [               1:0] err_kind;
  logic [               3:0] err_op;
  logic [               4:0] err_node;
  logic [               1:0] err_part;
  logic [              39:0] err_addr;
  logic [               3:0] busy;

  nk_axi dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .in_flit_valid_i   (in_flit_valid),
      .in_flit_i         (in_flit),
      .in_credit_valid_o (in_credit_valid),
      .in_credit_vc_o    (in_credit_vc),
      .out_flit_valid_o  (out_flit_valid),
      .out_flit_o        (out_flit),
      .out_credit_valid_i(out_credit_valid),
      .out_credit_vc_i   (out_credit_vc),
      .m_axi_awid_o      (awid),
      .m_axi_awaddr_o    (awaddr),
      .m_axi_awlen_o     (awlen),
      .m_axi_awsize_o    (awsize),
      .m_axi_awburst_o   (awburst),
      .m_axi_awlock_o    (awlock),
      .m_axi_awcache_o   (awcache),
      .m_axi_awprot_o    (awprot),
      .m_axi_awqos_o     (awqos),
      .m_axi_awvalid_o   (awvalid),
      .m_axi_awready_i   (awready),
      .m_axi_wdata_o     (wdata),
      .m_axi_wstrb_o     (wstrb),
      .m_axi_wlast_o     (wlast),
      .m_axi_wvalid_o    (wvalid),
      .m_axi_wready_i    (wready),
      .m_axi_bid_i       (bid),
      .m_axi_bresp_i     (bresp),
      .m_axi_bvalid_i    (bvalid),
      .m_axi_bready_o    (bready),
      .m_axi_arid_o      (arid),
      .m_axi_araddr_o    (araddr),
      .m_axi_arlen_o     (arlen),
      .m_axi_arsize_o    (arsize),
      .m_axi_arburst_o   (arburst),
      .m_axi_arlock_o    (arlock),
      .m_axi_arcache_o   (arcache),
      .m_axi_arprot_o    (arprot),
      .m_axi_arqos_o     (arqos),
      .m_axi_arvalid_o   (arvalid),
      .m_axi_arready_i   (arready),
      .m_axi_rid_i       (rid),
      .m_axi_rdata_i     (rdata),
      .m_axi_rresp_i     (rresp),
      .m_axi_rlast_i     (rlast),
      .m_axi_rvalid_i    (rvalid),
      .m_axi_rready_o    (rready),
      .err_valid_o       (err_valid),
      .err_ready_i       (err_ready),
      .err_kind_o        (err_kind),
      .err_op_o          (err_op),
      .err_node_o        (err_node),
      .err_part_o        (err_part),
      .err_addr_o        (err_addr),
      .busy_o            (busy)
  );

  // ==========================================================================
  // Random numbers and failure accounting
  // ==========================================================================

  int unsigned rng_state;
  int          errors;
  int          scen_errors;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int range(int lo, int hi);
    return lo + int'(rnd() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("[%0d] FAIL %s", cycle, msg);
  endfunction

  // ==========================================================================
  // Scenario knobs
  // ==========================================================================

  int p_issue;  // percent per source and cycle
  int p_axi_ready;  // AR, AW and W ready
  int p_drain;  // mesh response drain per row and cycle
  int p_err_ready;
  int lat_min;
  int lat_max;
  int private_blocks;
  int mix_shared;  // percent of requests to the shared region
  int mix_error;  // percent to the bus-error region
  int mix_blocked;  // percent that the window check blocks
  int mix_write;  // percent writes among plain requests
  int fixed_size;  // -1 random, else this size
  int part_size                                                       [4];  // -1 follows fixed_size
  bit stray_flits;  // send response-vnet flits to nk_axi now and then
  bit traffic_on;
  int weight                                                          [4];
  int quota                                                           [4];
  int part_vc                                                         [4];

  // Read stream to one block with a write to it now and then
  bit stream_on;
  int stream_writer;  // source that sends the writes
  int stream_write_worst;
  int stream_writes_done;

  // ==========================================================================
  // Reference model of the configuration and the memory
  // ==========================================================================

  function automatic logic [7:0] init_byte(logic [39:0] a);
    logic [31:0] h;
    h = a[31:0] * 32'h9e37_79b1 ^ {24'd0, a[39:32]};
    return h[23:16] ^ h[7:0];
  endfunction

  logic [7:0] slave_mem[logic [39:0]];
  logic [7:0] ref_mem  [logic [39:0]];

  function automatic logic [7:0] slave_rd(logic [39:0] a);
    return slave_mem.exists(a) ? slave_mem[a] : init_byte(a);
  endfunction

  function automatic logic [7:0] ref_rd(logic [39:0] a);
    return ref_mem.exists(a) ? ref_mem[a] : init_byte(a);
  endfunction

  // Partition of a source: its column, or its row when each partition
  // should have an ejection stream of its own.
  bit part_by_row;

  function automatic int part_of_source(int s);
    return part_by_row ? s / COLS : s % COLS;
  endfunction

  // Windows as programmed, in pages
  typedef struct packed {
    logic [27:0] base;
    logic [27:0] limit;
    logic [2:0]  perm;
  } win_t;
  win_t win[4][8];

  function automatic void build_cfg();
    cfg = '0;
    for (int p = 0; p < 4; p++) begin
      for (int w = 0; w < 8; w++) win[p][w] = '0;
      win[p][0] = '{base: 28'h0009_0000, limit: 28'h000b_ffff, perm: (p < 2) ? 3'b111 : 3'b011};
      win[p][1] = '{base: 28'h000d_0000, limit: 28'h000d_ffff, perm: 3'b001};
      win[p][2] = '{base: 28'h0001_0000, limit: 28'h0001_ffff, perm: 3'b011};
      for (int w = 0; w < 8; w++) begin
        cfg[p*NK_CFG_PART_W+w*NK_CFG_WIN_W+NK_WIN_BASE_LSB+:28]  = win[p][w].base;
        cfg[p*NK_CFG_PART_W+w*NK_CFG_WIN_W+NK_WIN_LIMIT_LSB+:28] = win[p][w].limit;
        cfg[p*NK_CFG_PART_W+w*NK_CFG_WIN_W+NK_WIN_PERM_LSB+:3]   = win[p][w].perm;
      end
      cfg[p*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:8] = 8'(weight[p]);
      cfg[p*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:7]  = 7'(quota[p]);
      cfg[p*NK_CFG_PART_W+NK_CFG_P_VC]            = 1'(part_vc[p]);
    end
  endfunction

  function automatic bit permitted(int p, logic [3:0] op, logic [39:0] a);
    logic [ 2:0] need;
    logic [27:0] page;
    page = a[39:12];
    if (op == NK_OP_READ) need = 3'b001;
    else if (op == NK_OP_FETCH) need = 3'b100;
    else if (op == NK_OP_WRITE) need = 3'b010;
    else return 1'b0;
    if (a < NK_DRAM_BASE) return 1'b0;
    for (int w = 0; w < 8; w++) begin
      if (win[p][w].perm != 0 && (win[p][w].perm & need) == need &&
          page >= win[p][w].base && page <= win[p][w].limit)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit in_region(logic [39:0] a, logic [39:0] region);
    return a[39:28] == region[39:28];
  endfunction

  function automatic int flits_of_response(logic [3:0] op, logic [2:0] size);
    if (op == NK_OP_WRITE || size <= 3) return 1;
    if (size == 4) return 2;
    if (size == 5) return 3;
    return 5;
  endfunction

  // ==========================================================================
  // Scoreboard of outstanding requests
  // ==========================================================================

  typedef struct {
    bit           valid;
    logic [3:0]   op;
    logic [2:0]   size;
    logic [1:0]   part;
    logic         vc;
    logic [39:0]  addr;
    logic [1:0]   status;
    bit           check_data;
    logic [511:0] block;
    int           sent;
  } req_t;

  req_t outst           [SOURCES][TAGS];
  int   free_tags       [SOURCES][   $];
  int   sent_count;
  int   done_count;
  int   last_done_cycle;

  typedef struct {
    logic [1:0]  kind;
    logic [3:0]  op;
    logic [4:0]  node;
    logic [1:0]  part;
    logic [39:0] addr;
  } report_t;

  report_t                 expected_reports[   $];
  int                      report_count;

  // ==========================================================================
  // Request generation and the inbound links
  // ==========================================================================

  logic    [NK_FLIT_W-1:0] txq             [ROWS] [2] [$];
  int                      in_credit       [ROWS] [4];

  function automatic logic [NK_FLIT_W-1:0] make_flit(logic [1:0] ftype, logic vc,
                                                     logic [127:0] payload);
    logic [NK_FLIT_W-1:0] f;
    f = '0;
    f[NK_F_PAYLOAD_LSB+:128] = payload;
    f[NK_F_TYPE_LSB+:2] = ftype;
    f[NK_F_VNET] = NK_VNET_REQ;
    f[NK_F_VC] = vc;
    f[NK_F_DSTX_LSB+:3] = NK_X_WEST;
    return f;
  endfunction

  function automatic logic [39:0] pick_address(int s, output logic [3:0] op,
                                               output logic [2:0] size);
    int          choice;
    logic [39:0] base;
    int          blk;
    if (stream_on) begin
      op   = (s == stream_writer) ? NK_OP_WRITE : NK_OP_READ;
      size = NK_SZ_64;
      return REGION_PRIVATE | (40'(stream_writer) << 16);
    end
    choice = range(0, 99);
    size   = (fixed_size >= 0) ? 3'(fixed_size) : 3'(range(0, 6));
    if (part_size[part_of_source(s)] >= 0) size = 3'(part_size[part_of_source(s)]);
    op   = chance(mix_write) ? NK_OP_WRITE : (chance(8) ? NK_OP_FETCH : NK_OP_READ);
    blk  = range(0, private_blocks - 1);
    base = REGION_PRIVATE | (40'(s) << 16);
    if (choice < mix_shared) begin
      base = REGION_SHARED;
      blk  = range(0, 3);
    end else if (choice < mix_shared + mix_error) begin
      base = REGION_ERROR | (40'(s) << 16);
    end else if (choice < mix_shared + mix_error + mix_blocked) begin
      case (range(
          0, 4
      ))
        0: base = REGION_CLOSED | (40'(s) << 16);
        1: base = REGION_LOW | (40'(s) << 16);
        2: begin
          base = REGION_RDONLY | (40'(s) << 16);
          op   = NK_OP_WRITE;
        end
        3: op = 4'(range(3, 15));
        default: op = NK_OP_FETCH;
      endcase
    end else if (chance(5)) begin
      base = REGION_RDONLY | (40'(s) << 16);
      op   = NK_OP_READ;
    end
    if (op == NK_OP_FETCH) size = NK_SZ_64;
    if (op > NK_OP_WRITE) size = chance(50) ? NK_SZ_4 : NK_SZ_8;
    return base + 40'(blk * 64) + 40'(range(0, 63) & ~((1 << size) - 1));
  endfunction

  task automatic send_request(int s);
    int           tag;
    int           row;
    int           col;
    logic [  3:0] op;
    logic [  2:0] size;
    logic [ 39:0] addr;
    logic [ 63:0] hdr;
    logic [ 63:0] mask;
    logic [ 63:0] word;
    logic [511:0] wblock;
    int           nbytes;
    int           off;
    req_t         r;

    tag = free_tags[s].pop_front();
    row = s / COLS;
    col = s % COLS;
    addr = pick_address(s, op, size);
    nbytes = 1 << size;
    off = int'(addr[5:0]);

    r.valid = 1;
    r.op = op;
    r.size = size;
    r.part = 2'(part_of_source(s));
    r.vc = 1'(part_vc[part_of_source(s)]);
    r.addr = addr;
    r.sent = cycle;
    r.check_data = 0;
    r.block = '0;
    if (!permitted(part_of_source(s), op, addr)) r.status = NK_ST_ACCESS;
    else if (in_region(addr, REGION_ERROR)) r.status = NK_ST_BUS;
    else r.status = NK_ST_OK;

    hdr = '0;
    hdr[NK_H_OP_LSB+:4] = op;
    hdr[NK_H_SIZE_LSB+:3] = size;
    hdr[NK_H_PART_LSB+:2] = r.part;
    hdr[NK_H_TAG_LSB+:4] = 4'(tag);
    hdr[NK_H_SRCX_LSB+:3] = 3'(col + 1);
    hdr[NK_H_SRCY_LSB+:2] = 2'(row);
    hdr[NK_H_ADDR_LSB+:40] = addr;

    // Write data and enables in block lanes
    wblock = '0;
    mask = '0;
    for (int i = 0; i < 64; i++) wblock[i*8+:8] = 8'(rnd());
    if (op == NK_OP_WRITE) begin
      for (int i = 0; i < nbytes; i++) begin
        if (size <= 3 || chance(85)) mask[off+i] = 1'b1;
      end
    end

    // Reference update and expected read data, in issue order of the source
    if (r.status == NK_ST_OK && !in_region(addr, REGION_SHARED)) begin
      if (op == NK_OP_WRITE) begin
        for (int i = 0; i < 64; i++) begin
          if (mask[i]) ref_mem[{addr[39:6], 6'd0}+40'(i)] = wblock[i*8+:8];
        end
      end else begin
        r.check_data = 1;
        for (int i = 0; i < 64; i++) r.block[i*8+:8] = ref_rd({addr[39:6], 6'd0} + 40'(i));
      end
    end
    // Stream reads race the writes of another partition, so their data is
    // either version of the block and is not compared.
    if (stream_on && s != stream_writer) r.check_data = 0;
    if (r.status != NK_ST_OK) begin
      expected_reports.push_back('{kind: (r.status == NK_ST_ACCESS) ? NK_ERR_WINDOW : NK_ERR_BUS,
                                 op: op, node: {2'(row), 3'(col + 1)}, part: r.part, addr: addr
                                 });
    end
    outst[s][tag] = r;
    sent_count++;

    // Flits
    if (op == NK_OP_WRITE && size >= NK_SZ_16) begin
      txq[row][r.vc].push_back(make_flit(NK_FT_HEAD, r.vc, {mask >> off, hdr}));
      for (int k = 0; k < nbytes / 16; k++) begin
        txq[row][r.vc].push_back(
            make_flit(
            (k == nbytes / 16 - 1) ? NK_FT_TAIL : NK_FT_BODY, r.vc, wblock[(off+16*k)*8+:128]));
      end
    end else begin
      word = '0;
      if (op != NK_OP_READ && op != NK_OP_FETCH && op != NK_OP_LR) begin
        word = wblock[{addr[5:3], 6'd0}+:64];
      end
      txq[row][r.vc].push_back(make_flit(NK_FT_SINGLE, r.vc, {word, hdr}));
    end
  endtask

  // Inbound link driver, one flit per row and cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flit_valid <= '0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        int vc;
        int start;
        bit sent;
        sent  = 0;
        start = range(0, 1);
        in_flit_valid[row] <= 1'b0;
        for (int k = 0; k < 2 && !sent; k++) begin
          vc = (start + k) % 2;
          if (txq[row][vc].size() != 0 && in_credit[row][vc] > 0) begin
            in_flit[row*NK_FLIT_W+:NK_FLIT_W] <= txq[row][vc].pop_front();
            in_flit_valid[row] <= 1'b1;
            in_credit[row][vc]--;
            sent = 1;
          end
        end
        if (!sent && stray_flits && chance(2)) begin
          vc = range(0, 1);
          if (in_credit[row][2+vc] > 0) begin
            logic [NK_FLIT_W-1:0] f;
            f = make_flit(NK_FT_SINGLE, 1'(vc), 128'(rnd()));
            f[NK_F_VNET] = NK_VNET_RSP;
            in_flit[row*NK_FLIT_W+:NK_FLIT_W] <= f;
            in_flit_valid[row] <= 1'b1;
            in_credit[row][2+vc]--;
          end
        end
      end
    end
  end

  // Credits from nk_axi and request generation
  always @(posedge clk) begin
    if (rst_n) begin
      for (int row = 0; row < ROWS; row++) begin
        if (in_credit_valid[row]) begin
          int idx;
          idx = int'(in_credit_vc[row*2+:2]);
          in_credit[row][idx]++;
          if (in_credit[row][idx] > NK_VC_DEPTH)
            fail($sformatf("row %0d credit overflow on VC %0d", row, idx));
        end
      end
      if (traffic_on) begin
        for (int s = 0; s < SOURCES; s++) begin
          if (stream_on && part_of_source(s) == part_of_source(stream_writer)) continue;
          if (free_tags[s].size() != 0 && chance(p_issue)) send_request(s);
        end
      end
    end
  end

  // ==========================================================================
  // Outbound links and response checking
  // ==========================================================================

  logic [NK_FLIT_W-1:0] rxbuf[ROWS][4][$];
  logic [NK_FLIT_W-1:0] rxpkt[ROWS][2][$];

  task automatic check_response(int row, int vc);
    logic [NK_FLIT_W-1:0] head;
    logic [         63:0] hdr;
    int                   col;
    int                   s;
    int                   tag;
    int                   n;
    req_t                 r;
    logic [        511:0] got;
    int                   off;
    int                   nbytes;

    head = rxpkt[row][vc][0];
    hdr = head[63:0];
    n = rxpkt[row][vc].size();
    col = int'(head[NK_F_DSTX_LSB+:3]) - 1;
    tag = int'(hdr[NK_H_TAG_LSB+:4]);
    if (col < 0 || col >= COLS || head[NK_F_DSTY_LSB+:2] != 2'(row)) begin
      fail($sformatf("row %0d response to a foreign node %h", row, head[NK_F_DSTX_LSB+:5]));
      return;
    end
    s = row * COLS + col;
    r = outst[s][tag];
    if (!r.valid) begin
      fail($sformatf("source %0d tag %0d response without request", s, tag));
      return;
    end
    outst[s][tag].valid = 0;
    free_tags[s].push_back(tag);
    done_count++;
    last_done_cycle = cycle;
    if (stream_on && s == stream_writer) begin
      stream_writes_done++;
      if (cycle - r.sent > stream_write_worst) stream_write_worst = cycle - r.sent;
    end

    if (hdr[NK_H_OP_LSB +: 4] != ((r.op == NK_OP_WRITE) ? NK_RSP_ACK : NK_RSP_DATA) ||
        hdr[NK_H_SIZE_LSB +: 3] != r.size || hdr[NK_H_PART_LSB +: 2] != r.part ||
        hdr[NK_H_SRCX_LSB +: 3] != NK_X_WEST || hdr[NK_H_SRCY_LSB +: 2] != 2'(row) ||
        hdr[NK_H_STATUS_LSB +: 2] != r.status || hdr[63:20] != '0 || vc != int'(r.vc)) begin
      fail($sformatf(
           "source %0d tag %0d header %h, expected op %0d size %0d status %0d vc %0d",
           s,
           tag,
           hdr,
           r.op,
           r.size,
           r.status,
           r.vc
           ));
    end
    if (n != flits_of_response(r.op, r.size)) begin
      fail($sformatf("source %0d tag %0d has %0d flits", s, tag, n));
      return;
    end

    // Data in block lanes, zero for an error
    got = '0;
    off = int'(r.addr[5:0]);
    nbytes = 1 << r.size;
    if (r.op == NK_OP_WRITE) return;
    if (n == 1) begin
      got[{r.addr[5:3], 6'd0}+:64] = head[127:64];
    end else begin
      if (head[127:64] != '0) fail($sformatf("source %0d tag %0d head data not zero", s, tag));
      for (int k = 1; k < n; k++) got[(off+16*(k-1))*8+:128] = rxpkt[row][vc][k][127:0];
    end
    for (int i = off; i < off + nbytes; i++) begin
      logic [7:0] want;
      want = (r.status != NK_ST_OK) ? 8'd0 : r.block[i*8+:8];
      if ((r.status != NK_ST_OK || r.check_data) && got[i*8+:8] != want) begin
        fail($sformatf(
             "source %0d tag %0d addr %h byte %0d: %h, expected %h",
             s,
             tag,
             r.addr,
             i,
             got[i*8+:8],
             want
             ));
        break;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      out_credit_valid <= '0;
    end else begin
      for (int row = 0; row < ROWS; row++) begin
        logic [NK_FLIT_W-1:0] f;
        int idx;
        int start;
        bit drained;

        // Take the flit into the buffer of its VC
        if (out_flit_valid[row]) begin
          f   = out_flit[row*NK_FLIT_W+:NK_FLIT_W];
          idx = {f[NK_F_VNET], f[NK_F_VC]};
          if (f[NK_F_VNET] != NK_VNET_RSP)
            fail($sformatf("row %0d request-vnet flit from nk_axi", row));
          rxbuf[row][idx].push_back(f);
          if (rxbuf[row][idx].size() > NK_VC_DEPTH)
            fail($sformatf("row %0d VC %0d overrun", row, idx));
        end

        // Drain one flit, return its credit
        out_credit_valid[row] <= 1'b0;
        drained = 0;
        start   = range(0, 3);
        if (chance(p_drain)) begin
          for (int k = 0; k < 4 && !drained; k++) begin
            idx = (start + k) % 4;
            if (rxbuf[row][idx].size() != 0) begin
              f = rxbuf[row][idx].pop_front();
              out_credit_valid[row]   <= 1'b1;
              out_credit_vc[row*2+:2] <= 2'(idx);
              drained = 1;
              rxpkt[row][idx%2].push_back(f);
              if (f[NK_F_TYPE_LSB+:2] == NK_FT_SINGLE || f[NK_F_TYPE_LSB+:2] == NK_FT_TAIL) begin
                check_response(row, idx % 2);
                rxpkt[row][idx%2].delete();
              end
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Error report port
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      err_ready <= 1'b0;
    end else begin
      if (err_valid && err_ready) begin
        int hit;
        hit = -1;
        foreach (expected_reports[i]) begin
          if (hit < 0 && expected_reports[i].kind == err_kind && expected_reports[i].op == err_op &&
              expected_reports[i].node == err_node && expected_reports[i].part == err_part &&
              expected_reports[i].addr == err_addr)
            hit = i;
        end
        if (hit < 0)
          fail($sformatf(
               "unexpected error report kind %0d op %0d node %h addr %h",
               err_kind,
               err_op,
               err_node,
               err_addr
               ));
        else expected_reports.delete(hit);
        report_count++;
      end
      err_ready <= chance(p_err_ready);
    end
  end

  // ==========================================================================
  // Random AXI slave
  // ==========================================================================

  typedef struct {
    logic [5:0]   id;
    logic [39:0]  addr;
    int           beats;
    int           sent;
    int           ready_at;
    logic [1:0]   resp;
    int           err_beat;
    int           part;
    logic [511:0] data;
  } burst_t;

  burst_t         rbursts      [  $];
  burst_t         awq          [  $];
  burst_t         bq           [  $];
  logic   [288:0] wq           [  $];
  bit             id_busy      [IDS];
  bit             id_write     [IDS];
  logic   [ 33:0] id_block     [IDS];
  int             id_part      [IDS];
  int             part_out     [  4];
  int             part_peak    [  4];
  int             total_out;
  int             total_peak;
  int             block_out;
  int             block_peak;
  int             beats_of_part[  4];
  bit             r_active;
  int             r_idx;

  function automatic int attributed_part(logic [39:0] a);
    if (in_region(a, REGION_SHARED)) return -1;
    // Every partition reads the stream block, which lies in the writer's region
    if (stream_on && a[39:6] == REGION_PRIVATE[39:6] + 34'(stream_writer << 10)) return -1;
    return part_of_source(int'(a[19:16]));
  endfunction

  function automatic logic [1:0] bus_resp(logic [39:0] a);
    if (!in_region(a, REGION_ERROR)) return 2'b00;
    return a[6] ? 2'b11 : 2'b10;
  endfunction

  task automatic accept_burst(logic [5:0] id, logic [39:0] a, int beats, string chan);
    int p;
    if (id_busy[id]) fail($sformatf("%s ID %0d reused while outstanding", chan, id));
    block_out = 0;
    for (int i = 0; i < IDS; i++) begin
      if (id_busy[i] && id_block[i] == a[39:6]) begin
        block_out++;
        if (chan == "AW" || id_write[i])
          fail($sformatf("%s block %h issued while ID %0d holds it", chan, a[39:6], i));
      end
    end
    if (block_out + 1 > block_peak) block_peak = block_out + 1;
    if (!permitted(
            0, NK_OP_READ, a
        ) && !permitted(
            0, NK_OP_WRITE, a
        ) && !in_region(
            a, REGION_RDONLY
        )) begin
      fail($sformatf("%s address %h outside every window", chan, a));
    end
    if (a[4:0] != 0 || (beats == 2 && a[5] != 0))
      fail($sformatf("%s address %h misaligned", chan, a));
    p = attributed_part(a);
    id_busy[id] = 1;
    id_write[id] = chan == "AW";
    id_block[id] = a[39:6];
    id_part[id] = p;
    total_out++;
    if (total_out > IDS) fail("more than 64 bursts outstanding");
    if (total_out > total_peak) total_peak = total_out;
    if (p >= 0) begin
      part_out[p]++;
      beats_of_part[p] += beats;
      if (part_out[p] > quota[p])
        fail($sformatf("partition %0d holds %0d bursts, quota %0d", p, part_out[p], quota[p]));
      if (part_out[p] > part_peak[p]) part_peak[p] = part_out[p];
    end
  endtask

  task automatic retire_burst(logic [5:0] id);
    if (!id_busy[id]) fail($sformatf("response for idle ID %0d", id));
    id_busy[id] = 0;
    total_out--;
    if (id_part[id] >= 0) part_out[id_part[id]]--;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      r_active = 0;
    end else begin

      // Address and data channels
      if (arvalid && arready) begin
        burst_t b;
        if (arsize != 3'd5 || arburst != 2'b01 || arlen > 1 || arlock || arcache != 4'b0011 ||
            arqos != 0 || arprot[1:0] != 2'b10)
          fail($sformatf("AR attributes %h", {arsize, arburst, arlen, arprot}));
        accept_burst(arid, araddr, int'(arlen) + 1, "AR");
        b.id = arid;
        b.addr = araddr;
        b.beats = int'(arlen) + 1;
        b.sent = 0;
        b.ready_at = cycle + range(lat_min, lat_max);
        b.resp = bus_resp(araddr);
        b.err_beat = range(0, b.beats - 1);
        for (int i = 0; i < 64; i++) b.data[i*8+:8] = slave_rd(araddr + 40'(i));
        rbursts.push_back(b);
      end
      if (awvalid && awready) begin
        burst_t b;
        if (awsize != 3'd5 || awburst != 2'b01 || awlen > 1 || awlock || awcache != 4'b0011 ||
            awqos != 0 || awprot != 3'b010)
          fail("AW attributes");
        accept_burst(awid, awaddr, int'(awlen) + 1, "AW");
        b.id = awid;
        b.addr = awaddr;
        b.beats = int'(awlen) + 1;
        b.resp = bus_resp(awaddr);
        awq.push_back(b);
      end
      if (wvalid && wready) wq.push_back({wlast, wstrb, wdata});
      arready <= chance(p_axi_ready);
      awready <= chance(p_axi_ready);
      wready  <= chance(p_axi_ready);

      // Write completes once its address and every beat are in
      if (awq.size() != 0 && wq.size() >= awq[0].beats) begin
        burst_t b;
        b = awq.pop_front();
        for (int k = 0; k < b.beats; k++) begin
          logic [288:0] beat;
          beat = wq.pop_front();
          if (beat[288] != (k == b.beats - 1))
            fail($sformatf("WLAST wrong on beat %0d of ID %0d", k, b.id));
          if (b.resp == 2'b00) begin
            for (int i = 0; i < 32; i++) begin
              if (beat[256+i]) slave_mem[b.addr+40'(32*k+i)] = beat[i*8+:8];
            end
          end
        end
        b.ready_at = cycle + range(lat_min, lat_max);
        bq.push_back(b);
      end

      // Write responses in any order
      if (bvalid && bready) begin
        retire_burst(bid);
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int pick;
        pick = -1;
        for (int t = 0; t < 4 && pick < 0; t++) begin
          int i;
          if (bq.size() != 0) begin
            i = range(0, bq.size() - 1);
            if (bq[i].ready_at <= cycle) pick = i;
          end
        end
        if (pick >= 0) begin
          bvalid <= 1'b1;
          bid <= bq[pick].id;
          bresp <= bq[pick].resp;
          bq.delete(pick);
        end
      end

      // Read data, interleaved between IDs
      if (rvalid && rready) begin
        rbursts[r_idx].sent++;
        if (rbursts[r_idx].sent == rbursts[r_idx].beats) begin
          retire_burst(rbursts[r_idx].id);
          rbursts.delete(r_idx);
        end
        rvalid <= 1'b0;
        r_active = 0;
      end
      if (!r_active) begin
        int pick;
        pick = -1;
        for (int t = 0; t < 4 && pick < 0; t++) begin
          int i;
          if (rbursts.size() != 0) begin
            i = range(0, rbursts.size() - 1);
            if (rbursts[i].ready_at <= cycle) pick = i;
          end
        end
        // The stream scenario needs an R channel that never idles while a
        // beat is ready, since its write bound counts R beats.
        if (stream_on) begin
          foreach (rbursts[i]) begin
            if (pick < 0 && rbursts[i].ready_at <= cycle) pick = i;
          end
        end
        if (pick >= 0) begin
          burst_t b;
          b = rbursts[pick];
          r_idx = pick;
          r_active = 1;
          rvalid <= 1'b1;
          rid <= b.id;
          rdata <= b.data[b.sent*256+:256];
          rlast <= b.sent == b.beats - 1;
          rresp <= (b.resp == 2'b10 && b.sent != b.err_beat) ? 2'b00 : b.resp;
        end
      end
    end
  end

  // ==========================================================================
  // Reset and busy checks
  // ==========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      if (arvalid || awvalid || wvalid || out_flit_valid != 0 || in_credit_valid != 0 || err_valid ||
          rready || bready) begin
        fail("an output is active during reset");
      end
    end else begin
      for (int i = 0; i < IDS; i++) begin
        if (id_busy[i] && id_part[i] >= 0 && !busy[id_part[i]]) begin
          fail($sformatf("busy_o[%0d] low while ID %0d is outstanding", id_part[i], i));
          break;
        end
      end
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic flush_testbench();
    for (int s = 0; s < SOURCES; s++) begin
      free_tags[s].delete();
      for (int t = 0; t < TAGS; t++) begin
        outst[s][t].valid = 0;
        free_tags[s].push_back(t);
      end
    end
    for (int row = 0; row < ROWS; row++) begin
      for (int k = 0; k < 4; k++) begin
        in_credit[row][k] = NK_VC_DEPTH;
        rxbuf[row][k].delete();
      end
      for (int k = 0; k < 2; k++) begin
        txq[row][k].delete();
        rxpkt[row][k].delete();
      end
    end
    rbursts.delete();
    awq.delete();
    bq.delete();
    wq.delete();
    for (int i = 0; i < IDS; i++) id_busy[i] = 0;
    for (int p = 0; p < 4; p++) begin
      part_out[p] = 0;
      part_peak[p] = 0;
      beats_of_part[p] = 0;
    end
    total_out  = 0;
    total_peak = 0;
    block_peak = 0;
    expected_reports.delete();
    // The slave model loses its memory with the cluster reset, and the
    // reference follows it.
    slave_mem.delete();
    ref_mem.delete();
  endtask

  task automatic defaults();
    p_issue = 20;
    p_axi_ready = 70;
    p_drain = 70;
    p_err_ready = 50;
    lat_min = 1;
    lat_max = 40;
    private_blocks = 16;
    mix_shared = 5;
    mix_error = 5;
    mix_blocked = 5;
    mix_write = 40;
    fixed_size = -1;
    stray_flits = 0;
    part_by_row = 0;
    stream_on = 0;
    for (int p = 0; p < 4; p++) begin
      weight[p] = 1;
      quota[p] = 16;
      part_size[p] = -1;
      part_vc[p] = p / 2;
    end
  endtask

  task automatic reset_cluster(int cycles);
    rst_n <= 1'b0;
    traffic_on = 0;
    repeat (cycles) @(posedge clk);
    flush_testbench();
    build_cfg();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Wait until every request has its response and the slave is empty
  task automatic drain(string name);
    int start;
    start = cycle;
    last_done_cycle = cycle;
    while (done_count != sent_count || total_out != 0 || txq_pending() != 0) begin
      @(posedge clk);
      if (cycle - last_done_cycle > STALL) begin
        fail($sformatf(
             "%s: no response for %0d cycles, %0d of %0d answered",
             name,
             STALL,
             done_count,
             sent_count
             ));
        break;
      end
    end
    // The last report can still wait in nk_axi's report register
    start = cycle;
    while ((err_valid || expected_reports.size() != 0) && cycle - start < STALL) @(posedge clk);
    repeat (20) @(posedge clk);
    if (expected_reports.size() != 0)
      fail($sformatf("%s: %0d error reports missing", name, expected_reports.size()));
    if (busy != 0) fail($sformatf("%s: busy_o %b after drain", name, busy));
    for (int s = 0; s < SOURCES; s++) begin
      if (free_tags[s].size() != TAGS) fail($sformatf("%s: source %0d lost a response", name, s));
    end
  endtask

  function automatic int txq_pending();
    int n;
    n = 0;
    for (int row = 0; row < ROWS; row++) n += txq[row][0].size() + txq[row][1].size();
    return n;
  endfunction

  // Final memory must match the reference for every private byte written
  task automatic check_memory(string name);
    int bad;
    bad = 0;
    foreach (ref_mem[a]) begin
      if (slave_rd(a) != ref_mem[a]) bad++;
    end
    if (bad != 0) fail($sformatf("%s: %0d bytes of memory differ from the reference", name, bad));
  endtask

  int passed;
  int failed;

  task automatic run(string name, int unsigned seed, int cycles);
    int errors_before;
    errors_before = errors;
    rng_state = seed;
    build_cfg();
    sent_count = 0;
    done_count = 0;
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
    traffic_on = 0;
    drain(name);
    check_memory(name);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s: %0d requests, peak %0d bursts, per partition %0d %0d %0d %0d", name,
               sent_count, total_peak, part_peak[0], part_peak[1], part_peak[2], part_peak[3]);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  function automatic void verdict(string name, bit ok);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  task automatic fairness(string name, int unsigned seed, bit mixed);
    real share[4];
    real want;
    int total_beats;
    int window_start[4];
    int window_end[4];
    bit ok;

    reset_cluster(3);
    defaults();
    for (int p = 0; p < 4; p++) weight[p] = p + 1;
    fixed_size = 3;
    if (mixed) part_size = '{6, 3, 6, 3};
    part_by_row = 1;
    private_blocks = 1024;
    mix_shared = 0;
    mix_error = 0;
    mix_blocked = 0;
    mix_write = 100;
    p_issue = 100;
    p_axi_ready = 100;
    p_drain = 100;
    lat_min = 1;
    lat_max = 4;
    fork
      run({name, "_traffic"}, seed, 6000);
      begin
        repeat (1000) @(posedge clk);
        window_start = beats_of_part;
        repeat (4096) @(posedge clk);
        window_end = beats_of_part;
      end
    join
    total_beats = 0;
    for (int p = 0; p < 4; p++) total_beats += window_end[p] - window_start[p];
    ok = 1;
    for (int p = 0; p < 4; p++) begin
      share[p] = real'(window_end[p] - window_start[p]) / real'(total_beats);
      want = real'(weight[p]) / 10.0;
      $display("%s: partition %0d weight %0d share %0.4f, programmed %0.4f", name, p, weight[p],
               share[p], want);
      if (share[p] < want * 0.95 || share[p] > want * 1.05) ok = 0;
    end
    verdict({name, "_share"}, ok);
  endtask

  // Read stream to one block from partitions 0 to 2, with a 64-byte write
  // to that block from partition 3 every few hundred cycles. Reads of the
  // block must be in flight together, and every write must be answered
  // within the bound of interface Section 12.3, 2L + 2N + 32 cycles for a
  // slave latency of at most L and N bursts of the block in flight.
  localparam int STREAM_WRITES = 8;

  task automatic read_stream(string name, int unsigned seed);
    int bound;
    reset_cluster(3);
    defaults();
    rng_state = seed;
    lat_min = 10;
    lat_max = 40;
    p_issue = 100;
    p_axi_ready = 100;
    p_drain = 100;
    part_vc = '{0, 0, 0, 1};
    stream_on = 1;
    stream_writer = 3;
    stream_write_worst = 0;
    stream_writes_done = 0;
    bound = 2 * lat_max + 2 * IDS + 32;
    fork
      run({name, "_traffic"}, seed, 4000);
      begin
        repeat (500) @(posedge clk);
        for (int k = 0; k < STREAM_WRITES; k++) begin
          send_request(stream_writer);
          while (stream_writes_done <= k && cycle < WATCHDOG) @(posedge clk);
          repeat (range(50, 150)) @(posedge clk);
        end
      end
    join
    $display("%s: %0d writes, worst %0d cycles against the bound of %0d, %0d reads of the block in flight at most",
             name, stream_writes_done, stream_write_worst, bound, block_peak);
    verdict({name, "_write_bound"},
            stream_writes_done == STREAM_WRITES && stream_write_worst <= bound);
    verdict({name, "_reads_together"}, block_peak > 1);
    stream_on = 0;
  endtask

  initial begin
    int errors_before;

    passed = 0;
    failed = 0;
    errors = 0;
    rng_state = SEED_MIXED;
    traffic_on = 0;
    in_flit = '0;
    out_credit_vc = '0;
    defaults();
    build_cfg();
    flush_testbench();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Mixed traffic with backpressure on every channel
    stray_flits = 1;
    run("mixed", SEED_MIXED, 4000);

    // ID exhaustion with late out-of-order responses
    reset_cluster(3);
    defaults();
    lat_min = 100;
    lat_max = 400;
    p_issue = 60;
    p_drain = 90;
    private_blocks = 1024;
    mix_shared = 0;
    mix_blocked = 0;
    run("id_exhaustion", SEED_IDS, 3000);
    verdict("id_exhaustion_peak", total_peak == IDS);

    // Unequal quotas
    reset_cluster(3);
    defaults();
    quota[0] = 2;
    quota[1] = 1;
    quota[2] = 16;
    quota[3] = 12;
    private_blocks = 1024;
    mix_shared = 0;
    mix_blocked = 0;
    lat_min = 50;
    lat_max = 150;
    p_issue = 60;
    run("quota", SEED_QUOTA, 3000);
    verdict("quota_peak",
            part_peak[0] == 2 && part_peak[1] == 1 && part_peak[2] == 16 && part_peak[3] == 12);

    // Same-block hazards
    reset_cluster(3);
    defaults();
    private_blocks = 2;
    mix_shared = 30;
    mix_write = 50;
    p_issue = 40;
    run("hazard", SEED_HAZARD, 4000);

    // Errors with a slow report port
    reset_cluster(3);
    defaults();
    mix_error   = 25;
    mix_blocked = 25;
    p_err_ready = 10;
    run("errors", SEED_ERRORS, 3000);

    // Shares of AXI beats under saturation, with one request size for
    // every partition and then with 64-byte and 8-byte partitions mixed
    fairness("fairness", SEED_FAIRNESS, 0);
    fairness("fairness_mixed", SEED_FAIRNESS, 1);

    // Reads of one block together, and a write to it within its bound
    read_stream("read_stream", SEED_STREAM);

    // Reset in mid-traffic, then traffic from the first cycle after release
    reset_cluster(3);
    defaults();
    rng_state = SEED_RESET;
    build_cfg();
    traffic_on = 1;
    p_issue = 50;
    repeat (range(300, 900)) @(posedge clk);
    errors_before = errors;
    rst_n <= 1'b0;
    traffic_on = 0;
    repeat (3) @(posedge clk);
    flush_testbench();
    sent_count = 0;
    done_count = 0;
    traffic_on = 1;
    rst_n <= 1'b1;
    @(posedge clk);
    for (int s = 0; s < SOURCES; s++) send_request(s);
    repeat (1500) @(posedge clk);
    traffic_on = 0;
    drain("reset_mid_traffic");
    check_memory("reset_mid_traffic");
    verdict("reset_mid_traffic", errors == errors_before);

    $display("nk_axi: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "nk_axi testbench failed");
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("watchdog: %0d cycles", cycle);
      $display("nk_axi: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

endmodule
