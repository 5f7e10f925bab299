// ============================================================================
// nk_ni_tb.sv : two network interfaces in loopback with home models
// ============================================================================

`timescale 1ns / 1ps

module nk_ni_tb;

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  // ==========================================================================
  // Test constants
  // ==========================================================================

  localparam int NIS = 2;
  localparam int KEYS = 64;
  localparam int WATCHDOG = 400000;
  localparam int STALL = 5000;

  localparam logic [39:0] WINDOW_BYTES = 40'h100;
  localparam logic [39:0] BLOCKED_OFS = 40'h1000;
  localparam logic [39:0] FAKE_OFS = 40'h800;
  localparam logic [4:0] FAKE_NODE = {2'd1, 3'd5};
  localparam logic [1:0] FAKE_PART = 2'd3;
  localparam logic [39:0] DRAM_REGION = 40'h00_8000_0000;
  localparam logic [39:0] DRAM_STRIDE = 40'h1000;

  // Named seeds, one per scenario
  localparam int unsigned SEED_MIXED = 32'h6d69_7865;
  localparam int unsigned SEED_SHARED = 32'h7368_6172;
  localparam int unsigned SEED_REGUL = 32'h7265_6775;
  localparam int unsigned SEED_BURST = 32'h6272_7374;
  localparam int unsigned SEED_RESET = 32'h7273_7421;
  localparam int unsigned SEED_SLOW = 32'h736c_6f77;
  localparam int unsigned SEED_WEIGHT = 32'h7767_6874;
  localparam int unsigned SEED_QUIET = 32'h7175_6965;
  localparam int unsigned SEED_ROWS = 32'h726f_7773;

  // ==========================================================================
  // Clock, reset, configuration
  // ==========================================================================

  logic                clk;
  logic                rst_n;
  logic [NK_CFG_W-1:0] cfg;
  int                  cycle;
  int                  passed;
  int                  failed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string what);
    failed++;
    if (failed <= 20) $display("[%0d] FAIL %s", cycle, what);
  endtask

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else fail(what);
  endtask

  // Tile 0 is in partition 1 and tile 1 in partition 2.
  function automatic logic [1:0] part_of(input int tile);
    return (tile == 0) ? 2'd1 : 2'd2;
  endfunction

  task automatic set_cfg(input bit level1, input bit level2, input bit regulate, input int rate,
                         input int burst);
    cfg = '0;
    for (int t = 0; t < NK_TILES; t++) cfg[NK_CFG_TILE_PART_LSB+2*t+:2] = part_of(t);
    for (int p = 0; p < NK_PARTS; p++) begin
      cfg[p*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:8] = 8'(p + 1);
      cfg[p*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:16] = 16'(rate);
      cfg[p*NK_CFG_PART_W+NK_CFG_P_MBURST_LSB+:16] = 16'(burst);
      cfg[p*NK_CFG_PART_W+NK_CFG_P_MEN] = regulate;
    end
    cfg[1*NK_CFG_PART_W+NK_CFG_P_VC] = level1;
    cfg[2*NK_CFG_PART_W+NK_CFG_P_VC] = level2;
  endtask

  // ==========================================================================
  // DUT signals
  // ==========================================================================

  logic                               tpreq_valid  [NIS];
  logic                               tpreq_ready  [NIS];
  logic [               NK_SRC_W-1:0] tpreq_src    [NIS];
  logic [           NK_VLSU_ID_W-1:0] tpreq_id     [NIS];
  logic [                NK_OP_W-1:0] tpreq_op     [NIS];
  logic [              NK_SIZE_W-1:0] tpreq_size   [NIS];
  logic [             NK_PADDR_W-1:0] tpreq_addr   [NIS];
  logic [         NK_BLOCK_BYTES-1:0] tpreq_mask   [NIS];
  logic [             NK_BLOCK_W-1:0] tpreq_wdata  [NIS];
  logic                               tprsp_valid  [NIS];
  logic                               tprsp_ready  [NIS];
  logic [               NK_SRC_W-1:0] tprsp_src    [NIS];
  logic [           NK_VLSU_ID_W-1:0] tprsp_id     [NIS];
  logic                               tprsp_store  [NIS];
  logic [                        1:0] tprsp_beat   [NIS];
  logic                               tprsp_last   [NIS];
  logic [           NK_PAYLOAD_W-1:0] tprsp_data   [NIS];
  logic                               tprsp_err    [NIS];
  logic                               out_valid    [NIS];
  logic [              NK_FLIT_W-1:0] out_flit     [NIS];
  logic                               out_credit   [NIS];
  logic [              NK_VCID_W-1:0] out_credit_vc[NIS];
  logic                               in_valid     [NIS];
  logic [              NK_FLIT_W-1:0] in_flit      [NIS];
  logic                               in_credit    [NIS];
  logic [              NK_VCID_W-1:0] in_credit_vc [NIS];
  logic [               NK_PARTS-1:0] hreq_valid   [NIS];
  logic [               NK_PARTS-1:0] hreq_ready   [NIS];
  logic [       NK_PARTS*NK_OP_W-1:0] hreq_op      [NIS];
  logic [     NK_PARTS*NK_SIZE_W-1:0] hreq_size    [NIS];
  logic [    NK_PARTS*NK_PADDR_W-1:0] hreq_addr    [NIS];
  logic [NK_PARTS*NK_BLOCK_BYTES-1:0] hreq_mask    [NIS];
  logic [    NK_PARTS*NK_BLOCK_W-1:0] hreq_wdata   [NIS];
  logic [     NK_PARTS*NK_HART_W-1:0] hreq_hart    [NIS];
  logic [               NK_PARTS-1:0] hreq_is_hart [NIS];
  logic [               NK_PARTS-1:0] hrsp_space   [NIS];
  logic [               NK_PARTS-1:0] hrsp_valid   [NIS];
  logic [   NK_PARTS*NK_STATUS_W-1:0] hrsp_status  [NIS];
  logic [    NK_PARTS*NK_BLOCK_W-1:0] hrsp_data    [NIS];
  logic                               err_valid    [NIS];
  logic                               err_ready    [NIS];
  logic [          NK_ERR_KIND_W-1:0] err_kind     [NIS];
  logic [                NK_OP_W-1:0] err_op       [NIS];
  logic [              NK_NODE_W-1:0] err_node     [NIS];
  logic [              NK_PART_W-1:0] err_part     [NIS];
  logic [             NK_PADDR_W-1:0] err_addr     [NIS];
  logic                               idle         [NIS];

  for (genvar n = 0; n < NIS; n++) begin : g_dut
    nk_ni u_ni (
        .clk_i                 (clk),
        .rst_ni                (rst_n),
        .cfg_i                 (cfg),
        .tile_id_i             (4'(n)),
        .tpreq_valid_i         (tpreq_valid[n]),
        .tpreq_ready_o         (tpreq_ready[n]),
        .tpreq_src_i           (tpreq_src[n]),
        .tpreq_id_i            (tpreq_id[n]),
        .tpreq_op_i            (tpreq_op[n]),
        .tpreq_size_i          (tpreq_size[n]),
        .tpreq_addr_i          (tpreq_addr[n]),
        .tpreq_mask_i          (tpreq_mask[n]),
        .tpreq_wdata_i         (tpreq_wdata[n]),
        .tprsp_valid_o         (tprsp_valid[n]),
        .tprsp_ready_i         (tprsp_ready[n]),
        .tprsp_src_o           (tprsp_src[n]),
        .tprsp_id_o            (tprsp_id[n]),
        .tprsp_store_o         (tprsp_store[n]),
        .tprsp_beat_o          (tprsp_beat[n]),
        .tprsp_last_o          (tprsp_last[n]),
        .tprsp_data_o          (tprsp_data[n]),
        .tprsp_err_o           (tprsp_err[n]),
        .lnk_out_valid_o       (out_valid[n]),
        .lnk_out_flit_o        (out_flit[n]),
        .lnk_out_credit_valid_i(out_credit[n]),
        .lnk_out_credit_vc_i   (out_credit_vc[n]),
        .lnk_in_valid_i        (in_valid[n]),
        .lnk_in_flit_i         (in_flit[n]),
        .lnk_in_credit_valid_o (in_credit[n]),
        .lnk_in_credit_vc_o    (in_credit_vc[n]),
        .hreq_valid_o          (hreq_valid[n]),
        .hreq_ready_i          (hreq_ready[n]),
        .hreq_op_o             (hreq_op[n]),
        .hreq_size_o           (hreq_size[n]),
        .hreq_addr_o           (hreq_addr[n]),
        .hreq_mask_o           (hreq_mask[n]),
        .hreq_wdata_o          (hreq_wdata[n]),
        .hreq_hart_o           (hreq_hart[n]),
        .hreq_is_hart_o        (hreq_is_hart[n]),
        .hrsp_space_o          (hrsp_space[n]),
        .hrsp_valid_i          (hrsp_valid[n]),
        .hrsp_status_i         (hrsp_status[n]),
        .hrsp_data_i           (hrsp_data[n]),
        .err_valid_o           (err_valid[n]),
        .err_ready_i           (err_ready[n]),
        .err_kind_o            (err_kind[n]),
        .err_op_o              (err_op[n]),
        .err_node_o            (err_node[n]),
        .err_part_o            (err_part[n]),
        .err_addr_o            (err_addr[n]),
        .idle_o                (idle[n])
    );
  end

  // ==========================================================================
  // Memory semantics, shared by the reference and the home models
  // ==========================================================================

  // Space 0 and 1 are the tile memories, 2 the edge nodes. Each space has a
  // reference copy (applied at issue) and a home copy (applied at grant).
  logic [7:0] ref_mem  [3][logic [39:0]];
  logic [7:0] home_mem [3][logic [39:0]];
  bit         ref_resv [3][logic [39:0]];
  bit         home_resv[3][logic [39:0]];

  function automatic logic [7:0] rd_byte(input bit home, input int space, input logic [39:0] a);
    if (home) return home_mem[space].exists(a) ? home_mem[space][a] : 8'(a * 7 + space);
    return ref_mem[space].exists(a) ? ref_mem[space][a] : 8'(a * 7 + space);
  endfunction

  function automatic void wr_byte(input bit home, input int space, input logic [39:0] a,
                                  input logic [7:0] v);
    if (home) home_mem[space][a] = v;
    else ref_mem[space][a] = v;
  endfunction

  function automatic logic [511:0] rd_block(input bit home, input int space, input logic [39:0] a);
    logic [511:0] blk;
    for (int i = 0; i < 64; i++) blk[i*8+:8] = rd_byte(home, space, {a[39:6], 6'(i)});
    return blk;
  endfunction

  function automatic bit resv_get(input bit home, input int space, input logic [39:0] w);
    if (home) return home_resv[space].exists(w) && home_resv[space][w];
    return ref_resv[space].exists(w) && ref_resv[space][w];
  endfunction

  function automatic void resv_set(input bit home, input int space, input logic [39:0] w,
                                   input bit v);
    if (home) home_resv[space][w] = v;
    else ref_resv[space][w] = v;
  endfunction

  function automatic logic [63:0] amo_result(input logic [3:0] op, input logic [2:0] size,
                                             input logic [63:0] old_v, input logic [63:0] arg);
    logic signed [63:0] so;
    logic signed [63:0] sa;
    logic        [63:0] uo;
    logic        [63:0] ua;
    if (size == NK_SZ_4) begin
      so = {{32{old_v[31]}}, old_v[31:0]};
      sa = {{32{arg[31]}}, arg[31:0]};
      uo = {32'd0, old_v[31:0]};
      ua = {32'd0, arg[31:0]};
    end else begin
      so = old_v;
      sa = arg;
      uo = old_v;
      ua = arg;
    end
    case (op)
      NK_OP_AMOSWAP: return arg;
      NK_OP_AMOADD:  return old_v + arg;
      NK_OP_AMOXOR:  return old_v ^ arg;
      NK_OP_AMOAND:  return old_v & arg;
      NK_OP_AMOOR:   return old_v | arg;
      NK_OP_AMOMIN:  return (so < sa) ? old_v : arg;
      NK_OP_AMOMAX:  return (so > sa) ? old_v : arg;
      NK_OP_AMOMINU: return (uo < ua) ? old_v : arg;
      default:       return (uo > ua) ? old_v : arg;
    endcase
  endfunction

  // Performs one request on a space and returns the response block in block
  // lanes. mask holds the bytes a WRITE touches.
  function automatic logic [511:0] perform(input bit home, input int space, input logic [3:0] op,
                                           input logic [2:0] size, input logic [39:0] addr,
                                           input logic [63:0] mask, input logic [511:0] wdata);
    logic [511:0] old_blk;
    logic [511:0] rsp;
    logic [ 39:0] word;
    logic [ 63:0] old_w;
    logic [ 63:0] arg;
    logic [ 63:0] new_w;
    int           lane;
    int           nbytes;
    old_blk = rd_block(home, space, addr);
    rsp     = old_blk;
    word    = {addr[39:3], 3'b000};
    lane    = int'(addr[5:3]);
    nbytes  = 1 << size;
    old_w   = old_blk[lane*64+:64];
    arg     = wdata[lane*64+:64];
    case (op)
      NK_OP_WRITE: begin
        for (int i = 0; i < 64; i++) begin
          if (mask[i]) wr_byte(home, space, {addr[39:6], 6'(i)}, wdata[i*8+:8]);
        end
        for (int i = 0; i < 64; i += 8) resv_set(home, space, {addr[39:6], 6'(i)}, 1'b0);
      end
      NK_OP_LR: resv_set(home, space, word, 1'b1);
      NK_OP_SC: begin
        rsp = '0;
        if (resv_get(home, space, word)) begin
          for (int i = 0; i < nbytes; i++) begin
            wr_byte(home, space, addr + 40'(i), arg[(int'(addr[2:0])+i)*8+:8]);
          end
          resv_set(home, space, word, 1'b0);
        end else begin
          rsp[lane*64] = 1'b1;
        end
      end
      NK_OP_READ, NK_OP_FETCH: ;
      default: begin
        if (size == NK_SZ_4) begin
          logic [31:0] o32;
          logic [31:0] a32;
          o32   = old_w[addr[2]*32+:32];
          a32   = arg[addr[2]*32+:32];
          new_w = amo_result(op, size, {32'd0, o32}, {32'd0, a32});
          for (int i = 0; i < 4; i++) wr_byte(home, space, addr + 40'(i), new_w[i*8+:8]);
        end else begin
          new_w = amo_result(op, size, old_w, arg);
          for (int i = 0; i < 8; i++) wr_byte(home, space, addr + 40'(i), new_w[i*8+:8]);
        end
        resv_set(home, space, word, 1'b0);
      end
    endcase
    return rsp;
  endfunction

  // ==========================================================================
  // Address map of the test
  // ==========================================================================

  function automatic logic [39:0] smem_base(input int tile);
    return NK_SMEM_BASE + 40'(tile) * 40'h2_0000;
  endfunction

  function automatic logic [39:0] dram_base(input int tile);
    return DRAM_REGION + 40'(tile) * DRAM_STRIDE;
  endfunction

  function automatic logic [4:0] node_of_tile(input int tile);
    return {2'(tile / 4), 3'(tile % 4 + 1)};
  endfunction

  // Destination node by Sections 6.1 and 9.1 of the interface specification
  function automatic logic [4:0] expected_dst(input int tile, input logic [39:0] addr);
    if (addr >= NK_SMEM_BASE && addr < NK_SMEM_BASE + 40'h20_0000)
      return node_of_tile(int'((addr - NK_SMEM_BASE) >> 17));
    if (addr >= NK_CTRL_BASE && addr < NK_CTRL_BASE + 40'h1_0000) return {2'd0, 3'd5};
    return {2'(tile / 4), 3'd0};
  endfunction

  function automatic int flits_of(input logic [2:0] size);
    case (size)
      NK_SZ_16: return 2;
      NK_SZ_32: return 3;
      NK_SZ_64: return 5;
      default:  return 1;
    endcase
  endfunction

  // ==========================================================================
  // Requesters and scoreboard
  // ==========================================================================

  typedef struct {
    bit           busy;
    bit           store;
    bit           err;
    logic [511:0] data;
    logic [63:0]  bytes;
    int           first;
    int           beats;
    int           seen;
  } expect_t;

  typedef struct {
    logic [3:0]  op;
    logic [4:0]  node;
    logic [1:0]  part;
    logic [39:0] addr;
  } errexp_t;

  expect_t expect_tbl    [NIS] [KEYS];
  errexp_t err_expect    [NIS] [   $];
  int      issued        [NIS];
  int      target        [NIS];
  int      outstanding;
  int      last_progress;
  int      req_rate;
  int      rsp_rate;
  int      grant_rate;
  int      link_rate;
  int      err_rate;
  bit      allow_errors;
  bit      traffic_on;
  bit      one_at_a_time;
  bit      share_mode;

  function automatic int key_of(input logic [1:0] src, input logic [3:0] id);
    return int'(src) * 16 + int'(id);
  endfunction

  // Space touched by an address, or -1 for a blocked tile memory block
  function automatic int space_of(input logic [39:0] addr);
    for (int t = 0; t < NIS; t++) begin
      if (addr >= smem_base(t) && addr < smem_base(t) + WINDOW_BYTES) return t;
      if (addr >= smem_base(t) + FAKE_OFS && addr < smem_base(t) + FAKE_OFS + 40'h400) return t;
      if (addr >= smem_base(t) + BLOCKED_OFS && addr < smem_base(t) + BLOCKED_OFS + WINDOW_BYTES)
        return -1;
    end
    return 2;
  endfunction

  task automatic new_request(input int n);
    logic [  1:0] src;
    logic [  3:0] id;
    logic [  3:0] op;
    logic [  2:0] size;
    logic [ 39:0] addr;
    logic [ 63:0] mask;
    logic [511:0] wdata;
    int           pick;
    int           region;
    int           tries;
    int           peer;

    peer  = 1 - n;
    tries = 0;
    do begin
      src = 2'($urandom_range(0, 2));
      id = (src == NK_SRC_IFETCH) ?
          4'd0 : (src == NK_SRC_CORE) ? 4'($urandom_range(0, 3)) : 4'($urandom_range(0, 15));
      tries++;
    end while (expect_tbl[n][key_of(
        src, id
    )].busy && tries < 16);
    if (expect_tbl[n][key_of(src, id)].busy) return;

    pick = $urandom_range(0, 99);
    if (share_mode) begin
      src = NK_SRC_VLSU;
      if (expect_tbl[n][key_of(src, id)].busy) return;
      op   = NK_OP_READ;
      size = NK_SZ_64;
    end else if (src == NK_SRC_IFETCH) begin
      op   = NK_OP_FETCH;
      size = NK_SZ_64;
    end else if (pick < 30) begin
      op   = NK_OP_READ;
      size = 3'($urandom_range(0, (src == NK_SRC_VLSU) ? 6 : 3));
    end else if (pick < 65) begin
      op   = NK_OP_WRITE;
      size = 3'($urandom_range(0, (src == NK_SRC_VLSU) ? 6 : 3));
    end else if (pick < 80 && src == NK_SRC_CORE) begin
      op   = 4'($urandom_range(NK_OP_AMOSWAP, NK_OP_AMOMAXU));
      size = 3'($urandom_range(2, 3));
    end else if (pick < 92 && src == NK_SRC_CORE) begin
      op   = ($urandom_range(0, 1) == 0) ? NK_OP_LR : NK_OP_SC;
      size = 3'($urandom_range(2, 3));
    end else if (pick < 96 && allow_errors && src == NK_SRC_CORE) begin
      op   = 4'($urandom_range(14, 15));
      size = NK_SZ_8;
    end else begin
      op   = NK_OP_READ;
      size = NK_SZ_8;
    end

    region = $urandom_range(0, 99);
    addr   = 40'($urandom_range(0, int'(WINDOW_BYTES) - 1));
    addr   = addr & ~((40'd1 << size) - 40'd1);
    if (op == NK_OP_FETCH || op == NK_OP_READ || op == NK_OP_WRITE) begin
      if (region < 60) addr = smem_base(peer) + addr;
      else if (region < 80) addr = dram_base(n) + addr;
      else if (region < 85 && op == NK_OP_READ && size <= NK_SZ_8)
        addr = NK_CTRL_BASE + 40'(n * 'h100) + addr;
      else if (region < 90 && allow_errors) addr = smem_base(peer) + BLOCKED_OFS + addr;
      else addr = smem_base(peer) + addr;
    end else if (region < 90 || !allow_errors) begin
      addr = smem_base(peer) + addr;
    end else begin
      addr = smem_base(peer) + BLOCKED_OFS + addr;
    end

    mask = '0;
    for (int i = 0; i < (1 << size); i++) mask[int'(addr[5:0])+i] = 1'b1;
    if (op == NK_OP_WRITE && size >= NK_SZ_16) begin
      for (int i = 0; i < 64; i++) if (mask[i] && $urandom_range(0, 7) == 0) mask[i] = 1'b0;
    end
    for (int i = 0; i < 16; i++) wdata[i*32+:32] = $urandom;

    tpreq_valid[n] <= 1'b1;
    tpreq_src[n]   <= src;
    tpreq_id[n]    <= id;
    tpreq_op[n]    <= op;
    tpreq_size[n]  <= size;
    tpreq_addr[n]  <= addr;
    tpreq_mask[n]  <= mask;
    tpreq_wdata[n] <= wdata;
    expect_tbl[n][key_of(src, id)].busy = 1'b1;
  endtask

  // Reference outcome of an accepted request, in issue order.
  task automatic accept(input int n);
    expect_t         e;
    errexp_t         ee;
    int              space;
    int              nbytes;
    logic    [511:0] blk;
    logic    [  2:0] size;
    logic    [ 39:0] addr;
    logic    [  3:0] op;
    size    = tpreq_size[n];
    addr    = tpreq_addr[n];
    op      = tpreq_op[n];
    nbytes  = 1 << size;
    space   = space_of(addr);
    e.busy  = 1'b1;
    e.store = (op == NK_OP_WRITE);
    e.err   = (space < 0) || (op > NK_OP_AMOMAXU);
    e.seen  = 0;
    e.bytes = '0;
    if (size <= NK_SZ_8) begin
      for (int i = 0; i < 8; i++) e.bytes[int'(addr[5:3])*8+i] = 1'b1;
    end else begin
      for (int i = 0; i < nbytes; i++) e.bytes[int'(addr[5:0])+i] = 1'b1;
    end
    e.first = (size == NK_SZ_64) ? 0 : (size == NK_SZ_32) ? int'({addr[5], 1'b0}) : int'(addr[5:4]);
    e.beats = e.store ? 1 : (size == NK_SZ_64) ? 4 : (size == NK_SZ_32) ? 2 : 1;
    if (e.err) begin
      e.data  = '0;
      ee.op   = op;
      ee.node = node_of_tile(n);
      ee.part = part_of(n);
      ee.addr = addr;
      err_expect[1-n].push_back(ee);
    end else begin
      blk = perform(1'b0, space, op, size, addr, tpreq_mask[n], tpreq_wdata[n]);
      e.data = blk;
    end
    expect_tbl[n][key_of(tpreq_src[n], tpreq_id[n])] = e;
    issued[n]++;
    outstanding++;
  endtask

  task automatic response_beat(input int n);
    int           key;
    logic [127:0] want;
    logic [127:0] got;
    key = key_of(tprsp_src[n], tprsp_id[n]);
    if (!expect_tbl[n][key].busy) begin
      fail($sformatf("ni%0d response for idle src %0d id %0d", n, tprsp_src[n], tprsp_id[n]));
      return;
    end
    check(tprsp_store[n] == expect_tbl[n][key].store, $sformatf("ni%0d store flag", n));
    check(tprsp_err[n] == expect_tbl[n][key].err, $sformatf("ni%0d err flag key %0d", n, key));
    if (!expect_tbl[n][key].store) begin
      check(int'(tprsp_beat[n]) == expect_tbl[n][key].first + expect_tbl[n][key].seen, $sformatf(
            "ni%0d beat order key %0d", n, key));
      want = expect_tbl[n][key].data[int'(tprsp_beat[n])*128+:128];
      got  = tprsp_data[n];
      for (int i = 0; i < 16; i++) begin
        if (expect_tbl[n][key].bytes[int'(tprsp_beat[n])*16+i] && want[i*8+:8] !== got[i*8+:8]) begin
          fail($sformatf(
               "ni%0d data key %0d beat %0d byte %0d want %h got %h",
               n,
               key,
               tprsp_beat[n],
               i,
               want[i*8+:8],
               got[i*8+:8]
               ));
          break;
        end
      end
      passed++;
    end
    expect_tbl[n][key].seen++;
    check(tprsp_last[n] == (expect_tbl[n][key].seen == expect_tbl[n][key].beats), $sformatf(
          "ni%0d last flag key %0d", n, key));
    if (tprsp_last[n]) begin
      expect_tbl[n][key].busy = 1'b0;
      outstanding--;
      last_progress = cycle;
    end
  endtask

  for (genvar n = 0; n < NIS; n++) begin : g_req
    always @(posedge clk) begin
      if (!rst_n) begin
        check(!tpreq_ready[n] && !tprsp_valid[n], $sformatf("ni%0d tile port active in reset", n));
        tpreq_valid[n] <= 1'b0;
        tprsp_ready[n] <= 1'b1;
      end else begin
        if (tpreq_valid[n] && tpreq_ready[n]) begin
          accept(n);
          tpreq_valid[n] <= 1'b0;
        end
        if (tprsp_valid[n] && tprsp_ready[n]) response_beat(n);
        tprsp_ready[n] <= ($urandom_range(0, 99) < rsp_rate);
        if ((!tpreq_valid[n] || tpreq_ready[n]) && traffic_on && issued[n] < target[n] &&
            (!one_at_a_time || (outstanding == 0 && !tpreq_valid[0] && !tpreq_valid[1])) &&
            $urandom_range(
                0, 99
            ) < req_rate) begin
          new_request(n);
        end
      end
    end
  end

  // ==========================================================================
  // Home models (nk_smem side of Section 9.3)
  // ==========================================================================

  typedef struct {
    bit           valid;
    logic [1:0]   status;
    logic [511:0] data;
  } hrsp_t;

  hrsp_t pipe[NIS][NK_PARTS][2];
  bit    grant_ok[NIS][NK_PARTS];
  int    grant_first[NIS];

  // Word lanes, that is banks, of a home access
  function automatic logic [7:0] bank_lanes(input logic [2:0] size, input logic [39:0] addr);
    case (size)
      NK_SZ_64: return 8'hff;
      NK_SZ_32: return 8'h0f << (4 * addr[5]);
      NK_SZ_16: return 8'h03 << (2 * addr[5:4]);
      default:  return 8'h01 << addr[5:3];
    endcase
  endfunction

  for (genvar n = 0; n < NIS; n++) begin : g_home
    // Each bank serves one access per cycle, as in nk_smem: partitions are
    // visited from a random one, and a request whose banks an earlier grant
    // of the cycle took waits. A blocked request takes no bank.
    always_comb begin
      logic [7:0] taken;
      taken = '0;
      hreq_ready[n] = '0;
      for (int k = 0; k < NK_PARTS; k++) begin
        int          p;
        logic [39:0] a;
        logic [ 7:0] lanes;
        p = (grant_first[n] + k) % NK_PARTS;
        a = hreq_addr[n][p*40+:40];
        lanes = bank_lanes(hreq_size[n][p*3+:3], a);
        if (hreq_valid[n][p] && hrsp_space[n][p] && grant_ok[n][p]) begin
          if (space_of(a) < 0) begin
            hreq_ready[n][p] = 1'b1;
          end else if ((taken & lanes) == '0) begin
            hreq_ready[n][p] = 1'b1;
            taken = taken | lanes;
          end
        end
      end
    end

    for (genvar p = 0; p < NK_PARTS; p++) begin : g_part
      assign hrsp_valid[n][p] = pipe[n][p][1].valid;
      assign hrsp_status[n][p*2+:2] = pipe[n][p][1].status;
      assign hrsp_data[n][p*512+:512] = pipe[n][p][1].data;
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        for (int p = 0; p < NK_PARTS; p++) begin
          pipe[n][p][0].valid <= 1'b0;
          pipe[n][p][1].valid <= 1'b0;
          grant_ok[n][p]      <= 1'b0;
        end
        err_ready[n]   <= 1'b0;
        grant_first[n] <= 0;
      end else begin
        err_ready[n]   <= ($urandom_range(0, 99) < err_rate);
        grant_first[n] <= $urandom_range(0, NK_PARTS - 1);
        for (int p = 0; p < NK_PARTS; p++) begin
          hrsp_t r;
          grant_ok[n][p] <= ($urandom_range(0, 99) < grant_rate);
          r.valid  = 1'b0;
          r.status = NK_ST_OK;
          r.data   = '0;
          if (hreq_valid[n][p] && hreq_ready[n][p]) begin
            logic [39:0] a;
            int          space;
            a = hreq_addr[n][p*40+:40];
            space = space_of(a);
            if (p == int'(FAKE_PART)) begin
              check(!hreq_is_hart[n][p], $sformatf("home%0d hart flag of an edge requester", n));
            end else begin
              check(hreq_is_hart[n][p] && hreq_hart[n][p*4+:4] == 4'(1 - n), $sformatf(
                    "home%0d hart field", n));
              check(p == int'(part_of(1 - n)), $sformatf("home%0d partition queue %0d", n, p));
            end
            r.valid = 1'b1;
            if (space < 0) begin
              r.status = NK_ST_ACCESS;
            end else begin
              check(space == n, $sformatf("home%0d address %h outside its memory", n, a));
              r.data = perform(
                1'b1,
                n,
                hreq_op[n][p*4+:4],
                hreq_size[n][p*3+:3],
                a,
                hreq_mask[n][p*64+:64],
                hreq_wdata[n][p*512+:512]
              );
            end
          end
          pipe[n][p][0] <= r;
          pipe[n][p][1] <= pipe[n][p][0];
        end
        if (err_valid[n] && err_ready[n]) begin
          if (err_expect[n].size() == 0) begin
            fail($sformatf("home%0d unexpected error report", n));
          end else begin
            errexp_t ee;
            ee = err_expect[n].pop_front();
            check(
                err_kind[n] == NK_ERR_WINDOW && err_op[n] == ee.op && err_node[n] == ee.node &&
                  err_part[n] == ee.part && err_addr[n] == ee.addr,
                $sformatf("home%0d error report fields op %0d addr %h", n, err_op[n], err_addr[n]));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Links with router buffers and the edge nodes
  // ==========================================================================

  // Flits from NI s wait in per-VC router buffers. A packet to the peer tile
  // is delivered to it. A packet to an edge node is absorbed, performed on
  // space 2 and answered by the edge responder.
  logic [NK_FLIT_W-1:0] rbuf     [NIS][NK_VCS] [$];
  bit                   to_edge  [NIS][NK_VCS];
  int                   credit_to[NIS][NK_VCS];
  int                   owner    [NIS][NK_VCS];
  logic [NK_FLIT_W-1:0] edge_q   [NIS][NK_VCS] [$];
  logic [NK_FLIT_W-1:0] edge_pkt [NIS][NK_VCS] [$];

  function automatic logic [NK_FLIT_W-1:0] make_flit(input logic [1:0] ftype, input bit vnet,
                                                     input bit vc, input logic [4:0] dst,
                                                     input logic [127:0] payload);
    return {6'd0, dst, vc, vnet, ftype, payload};
  endfunction

  // Independent decode of a request packet and the edge node's answer
  task automatic edge_answer(input int s, input int v);
    logic [NK_FLIT_W-1:0] head;
    logic [         63:0] hdr;
    logic [          3:0] op;
    logic [          2:0] size;
    logic [         39:0] addr;
    logic [         63:0] mask;
    logic [        511:0] wdata;
    logic [        511:0] blk;
    logic [          4:0] src;
    logic [         63:0] rh;
    int                   nflits;
    int                   seg;
    head = edge_pkt[s][v][0];
    hdr  = head[63:0];
    op   = hdr[3:0];
    size = hdr[6:4];
    addr = hdr[57:18];
    src  = {hdr[17:16], hdr[15:13]};
    check(hdr[8:7] == part_of(s), $sformatf("edge packet partition from ni%0d", s));
    check(src == node_of_tile(s), $sformatf("edge packet source from ni%0d", s));
    check(hdr[63:58] == 6'd0, "request header reserved bits");
    check({head[136:135], head[134:132]} == expected_dst(s, addr), $sformatf(
          "destination of %h from ni%0d", addr, s));
    nflits = (op == NK_OP_WRITE) ? flits_of(size) : 1;
    check(edge_pkt[s][v].size() == nflits, $sformatf("edge packet length op %0d size %0d", op, size
          ));
    mask  = '0;
    wdata = '0;
    if (size <= NK_SZ_8) begin
      for (int i = 0; i < (1 << size); i++) mask[int'(addr[5:0])+i] = 1'b1;
      for (int w = 0; w < 8; w++) wdata[w*64+:64] = head[127:64];
    end else begin
      for (int i = 0; i < (1 << size); i++) mask[int'(addr[5:0])+i] = head[64+i];
      seg = (size == NK_SZ_64) ? 0 : (size == NK_SZ_32) ? int'({addr[5], 1'b0}) : int'(addr[5:4]);
      for (int f = 1; f < nflits; f++) wdata[(seg+f-1)*128+:128] = edge_pkt[s][v][f][127:0];
    end
    blk = perform(1'b1, 2, op, size, addr, mask, wdata);

    rh = '0;
    rh[3:0] = (op == NK_OP_WRITE) ? NK_RSP_ACK : NK_RSP_DATA;
    rh[6:4] = size;
    rh[8:7] = hdr[8:7];
    rh[12:9] = hdr[12:9];
    rh[15:13] = (addr >= NK_CTRL_BASE && addr < NK_CTRL_BASE + 40'h1_0000) ? 3'd5 : 3'd0;
    rh[17:16] = 2'd0;
    rh[19:18] = NK_ST_OK;
    if (op == NK_OP_WRITE || size <= NK_SZ_8) begin
      edge_q[s][2+v].push_back(make_flit(
                               NK_FT_SINGLE,
                               1'b1,
                               1'(v),
                               src,
                               {
                                 (op == NK_OP_WRITE) ? 64'd0 : blk[int'(addr[5:3])*64+:64], rh
                               }
                               ));
    end else begin
      nflits = flits_of(size);
      seg = (size == NK_SZ_64) ? 0 : (size == NK_SZ_32) ? int'({addr[5], 1'b0}) : int'(addr[5:4]);
      edge_q[s][2+v].push_back(make_flit(NK_FT_HEAD, 1'b1, 1'(v), src, {64'd0, rh}));
      for (int f = 1; f < nflits; f++) begin
        edge_q[s][2+v].push_back(
            make_flit(
            (f == nflits - 1) ? NK_FT_TAIL : NK_FT_BODY, 1'b1, 1'(v), src, blk[(seg+f-1)*128+:128]
            ));
      end
    end
    edge_pkt[s][v].delete();
  endtask

  bit          fake_on;
  int          fake_level;
  bit          fake_busy  [    16];
  logic [39:0] fake_addr  [    16];
  logic [ 2:0] fake_size  [    16];
  bit          fake_mixed;
  int          fake_tag   [NK_VCS];
  int          fake_beat  [NK_VCS];
  int          fake_done;

  // Responses to the nk_lhm node: reads of memory nobody writes
  task automatic fake_sink(input int v, input logic [NK_FLIT_W-1:0] f);
    logic [511:0] blk;
    logic [ 39:0] a;
    logic [  2:0] size;
    int           first;
    if (f[129:128] == NK_FT_HEAD || f[129:128] == NK_FT_SINGLE) begin
      fake_tag[v]  = int'(f[12:9]);
      fake_beat[v] = 0;
      check(f[8:7] == FAKE_PART && f[19:18] == NK_ST_OK && fake_busy[fake_tag[v]],
            "edge requester response header");
    end
    a     = fake_addr[fake_tag[v]];
    size  = fake_size[fake_tag[v]];
    blk   = rd_block(1'b0, 1, a);
    first = (size == NK_SZ_64) ? 0 : (size == NK_SZ_32) ? int'({a[5], 1'b0}) : int'(a[5:4]);
    if (f[129:128] == NK_FT_SINGLE) begin
      check(f[127:64] == blk[int'(a[5:3])*64+:64], "edge requester response word");
    end else if (f[129:128] != NK_FT_HEAD) begin
      check(f[127:0] == blk[(first+fake_beat[v])*128+:128], "edge requester response data");
      fake_beat[v]++;
    end
    if (is_tail(f)) begin
      check(fake_beat[v] == flits_of(size) - 1, "edge requester response length");
      fake_busy[fake_tag[v]] = 1'b0;
      fake_done++;
    end
  endtask

  function automatic bit is_tail(input logic [NK_FLIT_W-1:0] f);
    return f[129:128] == NK_FT_TAIL || f[129:128] == NK_FT_SINGLE;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < NIS; s++) begin
        for (int v = 0; v < NK_VCS; v++) begin
          rbuf[s][v].delete();
          edge_q[s][v].delete();
          edge_pkt[s][v].delete();
          to_edge[s][v]   = 1'b0;
          credit_to[s][v] = NK_VC_DEPTH;
          owner[s][v]     = -1;
        end
        in_valid[s]      <= 1'b0;
        out_credit[s]    <= 1'b0;
        out_credit_vc[s] <= '0;
      end
    end else begin
      bit delivered[NIS];

      // Flits from every NI, and credits for every ejection buffer
      for (int s = 0; s < NIS; s++) begin
        if (out_valid[s]) begin
          int vcid;
          vcid = int'({out_flit[s][NK_F_VNET], out_flit[s][NK_F_VC]});
          rbuf[s][vcid].push_back(out_flit[s]);
          if (out_flit[s][NK_F_VNET] == NK_VNET_REQ) begin
            check(out_flit[s][NK_F_VC] == cfg[int'(part_of(s))*NK_CFG_PART_W+NK_CFG_P_VC],
                  $sformatf("ni%0d request off its partition's VC level", s));
          end else if ({out_flit[s][136:135], out_flit[s][134:132]} == FAKE_NODE) begin
            check(out_flit[s][NK_F_VC] == 1'(fake_level), "response off the request's VC level");
          end else begin
            check(out_flit[s][NK_F_VC] == cfg[int'(part_of(1-s))*NK_CFG_PART_W+NK_CFG_P_VC],
                  $sformatf("ni%0d response off the request's VC level", s));
          end
          if (rbuf[s][vcid].size() > NK_VC_DEPTH)
            fail($sformatf("ni%0d overran router VC %0d", s, vcid));
        end
        if (in_credit[s]) begin
          credit_to[s][int'(in_credit_vc[s])]++;
          if (credit_to[s][int'(in_credit_vc[s])] > NK_VC_DEPTH)
            fail($sformatf("ni%0d returned too many credits", s));
        end
        in_valid[s]   <= 1'b0;
        out_credit[s] <= 1'b0;
        delivered[s] = 1'b0;
      end

      // One flit per cycle leaves the router buffers of each NI
      for (int s = 0; s < NIS; s++) begin
        int r;
        int start;
        bit moved;
        r = 1 - s;
        moved = 1'b0;
        start = $urandom_range(0, NK_VCS - 1);
        if ($urandom_range(0, 99) < link_rate) begin
          for (int k = 0; k < NK_VCS && !moved; k++) begin
            int                   v;
            logic [NK_FLIT_W-1:0] f;
            v = (start + k) % NK_VCS;
            if (rbuf[s][v].size() != 0) begin
              f = rbuf[s][v][0];
              if (f[129:128] == NK_FT_HEAD || f[129:128] == NK_FT_SINGLE)
                to_edge[s][v] = ({f[136:135], f[134:132]} != node_of_tile(r));
              if (to_edge[s][v]) begin
                void'(rbuf[s][v].pop_front());
                if (v >= NK_VCS_PER_VNET) begin
                  fake_sink(v, f);
                end else begin
                  edge_pkt[s][v].push_back(f);
                  if (is_tail(f)) edge_answer(s, v);
                end
                moved = 1'b1;
              end else if (credit_to[r][v] > 0 && (owner[r][v] == -1 || owner[r][v] == s)) begin
                void'(rbuf[s][v].pop_front());
                in_valid[r] <= 1'b1;
                in_flit[r]  <= f;
                credit_to[r][v]--;
                owner[r][v] = is_tail(f) ? -1 : s;
                delivered[r] = 1'b1;
                moved = 1'b1;
              end
              if (moved) begin
                out_credit[s]    <= 1'b1;
                out_credit_vc[s] <= 2'(v);
              end
            end
          end
        end
      end

      // A second remote partition at tile 1, sent from the nk_lhm node
      if (fake_on && edge_q[1][fake_level].size() == 0 && (!fake_mixed || $urandom_range(
              0, 99
          ) < 35)) begin
        for (int t = 0; t < 16; t++) begin
          if (!fake_busy[t] && edge_q[1][fake_level].size() == 0) begin
            logic [63:0] hdr;
            fake_busy[t] = 1'b1;
            fake_size[t] = fake_mixed ? 3'($urandom_range(0, 6)) : NK_SZ_64;
            fake_addr[t] = smem_base(1) + FAKE_OFS + 40'(t * 64);
            if (fake_mixed)
              fake_addr[t] += 40'($urandom_range(0, 63)) & ~((40'd1 << fake_size[t]) - 1);
            hdr        = '0;
            hdr[3:0]   = NK_OP_READ;
            hdr[6:4]   = fake_size[t];
            hdr[8:7]   = FAKE_PART;
            hdr[12:9]  = 4'(t);
            hdr[15:13] = FAKE_NODE[2:0];
            hdr[17:16] = FAKE_NODE[4:3];
            hdr[57:18] = fake_addr[t];
            edge_q[1][fake_level].push_back(
                make_flit(NK_FT_SINGLE, 1'b0, 1'(fake_level), node_of_tile(1), {64'd0, hdr}));
          end
        end
      end

      // Edge responses use a free cycle of the link into their requester
      for (int r = 0; r < NIS; r++) begin
        if (!delivered[r] && $urandom_range(0, 99) < link_rate) begin
          for (int v = 0; v < NK_VCS && !delivered[r]; v++) begin
            if (edge_q[r][v].size() != 0 && credit_to[r][v] > 0 && (owner[r][v] == -1 || owner[r][v] == 2)) begin
              logic [NK_FLIT_W-1:0] f;
              f = edge_q[r][v].pop_front();
              in_valid[r] <= 1'b1;
              in_flit[r]  <= f;
              credit_to[r][v]--;
              owner[r][v]  = is_tail(f) ? -1 : 2;
              delivered[r] = 1'b1;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Regulator measurement
  // ==========================================================================

  int charged[NIS];

  always @(posedge clk) begin
    for (int s = 0; s < NIS; s++) begin
      if (rst_n && out_valid[s] && out_flit[s][NK_F_VNET] == NK_VNET_REQ &&
          (out_flit[s][129:128] == NK_FT_HEAD || out_flit[s][129:128] == NK_FT_SINGLE)) begin
        logic [3:0] op;
        logic [2:0] size;
        op   = out_flit[s][3:0];
        size = out_flit[s][6:4];
        charged[s] += ((op == NK_OP_WRITE) ? flits_of(
            size
        ) : 1) + ((op == NK_OP_WRITE) ? 1 : flits_of(
            size
        ));
      end
    end
  end

  // ==========================================================================
  // Response flits injected by tile 1, per partition
  // ==========================================================================

  int share[NK_PARTS];

  always @(posedge clk) begin
    if (rst_n && out_valid[1] && out_flit[1][NK_F_VNET] == NK_VNET_RSP &&
        (out_flit[1][129:128] == NK_FT_HEAD || out_flit[1][129:128] == NK_FT_SINGLE)) begin
      share[int'(out_flit[1][8:7])] += (out_flit[1][3:0] == NK_RSP_ACK) ? 1 :
          flits_of(out_flit[1][6:4]);
    end
  end

  // ==========================================================================
  // Cycles in which two responses with status OK reach tile 1's home NI
  // ==========================================================================

  int arrivals_together;

  always @(posedge clk) begin
    int ok;
    ok = 0;
    for (int p = 0; p < NK_PARTS; p++) begin
      if (rst_n && hrsp_valid[1][p] && hrsp_status[1][p*2+:2] == NK_ST_OK) ok++;
    end
    if (ok >= 2) arrivals_together++;
  end

  // ==========================================================================
  // Unloaded latencies, smallest seen per path
  // ==========================================================================

  int mark_accept[NIS] = '{default: -10000};
  int mark_rsp_in[NIS] = '{default: -10000};
  int mark_req_in[NIS] = '{default: -10000};
  int mark_hrsp  [NIS] = '{default: -10000};
  int lat_req    [NIS];
  int lat_rsp    [NIS];
  int lat_home   [NIS];
  int lat_answer [NIS];
  bit prev_tprsp [NIS];
  bit prev_hreq  [NIS];

  task automatic reset_latency();
    for (int n = 0; n < NIS; n++) begin
      lat_req[n]    = 1000;
      lat_rsp[n]    = 1000;
      lat_home[n]   = 1000;
      lat_answer[n] = 1000;
    end
  endtask

  always @(posedge clk) begin
    for (int n = 0; n < NIS; n++) begin
      bit single_in;
      single_in = in_valid[n] && in_flit[n][129:128] == NK_FT_SINGLE;
      if (out_valid[n] && out_flit[n][NK_F_VNET] == NK_VNET_REQ &&
          (out_flit[n][129:128] == NK_FT_HEAD || out_flit[n][129:128] == NK_FT_SINGLE) &&
          cycle - mark_accept[n] < lat_req[n])
        lat_req[n] = cycle - mark_accept[n];
      if (tprsp_valid[n] && !prev_tprsp[n] && cycle - mark_rsp_in[n] < lat_rsp[n])
        lat_rsp[n] = cycle - mark_rsp_in[n];
      if ((|hreq_valid[n]) && !prev_hreq[n] && cycle - mark_req_in[n] < lat_home[n])
        lat_home[n] = cycle - mark_req_in[n];
      if (out_valid[n] && out_flit[n][NK_F_VNET] == NK_VNET_RSP &&
          (out_flit[n][129:128] == NK_FT_HEAD || out_flit[n][129:128] == NK_FT_SINGLE) &&
          cycle - mark_hrsp[n] < lat_answer[n])
        lat_answer[n] = cycle - mark_hrsp[n];

      // Marks are taken only where nothing else is in flight on the path.
      if (tpreq_valid[n] && tpreq_ready[n] && idle[n]) mark_accept[n] = cycle;
      if (single_in && in_flit[n][NK_F_VNET] == NK_VNET_RSP && !tprsp_valid[n])
        mark_rsp_in[n] = cycle;
      if (single_in && in_flit[n][NK_F_VNET] == NK_VNET_REQ && hreq_valid[n] == '0)
        mark_req_in[n] = cycle;
      if (hrsp_valid[n] != '0) mark_hrsp[n] = cycle;
      prev_tprsp[n] = tprsp_valid[n];
      prev_hreq[n]  = |hreq_valid[n];
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic sync_reference();
    for (int sp = 0; sp < 3; sp++) begin
      ref_mem[sp]  = home_mem[sp];
      ref_resv[sp] = home_resv[sp];
    end
  endtask

  task automatic clear_scoreboard();
    for (int n = 0; n < NIS; n++) begin
      for (int k = 0; k < KEYS; k++) expect_tbl[n][k].busy = 1'b0;
      err_expect[n].delete();
    end
    outstanding = 0;
  endtask

  task automatic compare_memory(input string name);
    int bad;
    bad = 0;
    for (int sp = 0; sp < 3; sp++) begin
      foreach (ref_mem[sp][a]) if (rd_byte(1'b1, sp, a) !== ref_mem[sp][a]) bad++;
      foreach (home_mem[sp][a]) if (rd_byte(1'b0, sp, a) !== home_mem[sp][a]) bad++;
    end
    check(bad == 0, $sformatf("%s: %0d bytes differ from the reference memory", name, bad));
  endtask

  task automatic drain(input string name);
    int start;
    start = cycle;
    last_progress = cycle;
    while ((issued[0] < target[0] || issued[1] < target[1] || outstanding != 0 ||
            err_expect[0].size() != 0 || err_expect[1].size() != 0) &&
           cycle - last_progress < STALL && cycle < WATCHDOG) begin
      @(posedge clk);
    end
    check(outstanding == 0 && issued[0] == target[0] && issued[1] == target[1], $sformatf(
          "%s: %0d requests outstanding after %0d cycles", name, outstanding, cycle - start));
    check(err_expect[0].size() == 0 && err_expect[1].size() == 0, $sformatf(
          "%s: error reports missing", name));
    repeat (20) @(posedge clk);
    check(idle[0] && idle[1], $sformatf("%s: tracker not empty at the end", name));
    compare_memory(name);
  endtask

  task automatic scenario(input string name, input int unsigned seed, input int count);
    void'($urandom(seed));
    for (int n = 0; n < NIS; n++) target[n] = issued[n] + count;
    traffic_on = 1'b1;
    drain(name);
    traffic_on = 1'b0;
    $display("[%0d] %s done, %0d and %0d requests", cycle, name, issued[0], issued[1]);
  endtask

  initial begin
    rst_n         = 1'b0;
    cycle         = 0;
    passed        = 0;
    failed        = 0;
    outstanding   = 0;
    traffic_on    = 1'b0;
    one_at_a_time = 1'b0;
    share_mode    = 1'b0;
    fake_on       = 1'b0;
    fake_mixed    = 1'b0;
    fake_done     = 0;
    for (int t = 0; t < 16; t++) fake_busy[t] = 1'b0;
    for (int p = 0; p < NK_PARTS; p++) share[p] = 0;
    allow_errors = 1'b1;
    req_rate     = 60;
    rsp_rate     = 80;
    grant_rate   = 70;
    link_rate    = 80;
    err_rate     = 50;
    for (int n = 0; n < NIS; n++) begin
      issued[n]  = 0;
      charged[n] = 0;
    end
    set_cfg(1'b0, 1'b1, 1'b0, 0, 0);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Unloaded latencies of the four paths through the NI
    one_at_a_time = 1'b1;
    req_rate = 50;
    rsp_rate = 100;
    grant_rate = 100;
    link_rate = 100;
    reset_latency();
    scenario("unloaded", SEED_QUIET, 200);
    for (int n = 0; n < NIS; n++) begin
      $display("ni%0d latency: request %0d, response %0d, home request %0d, home response %0d", n,
               lat_req[n], lat_rsp[n], lat_home[n], lat_answer[n]);
    end
    one_at_a_time = 1'b0;
    req_rate = 60;
    rsp_rate = 80;
    grant_rate = 70;
    link_rate = 80;

    // Both levels, random backpressure everywhere
    scenario("mixed", SEED_MIXED, 3000);

    // Both partitions on one VC level
    set_cfg(1'b1, 1'b1, 1'b0, 0, 0);
    repeat (4) @(posedge clk);
    scenario("shared level", SEED_SHARED, 2000);

    // Slow consumers: home grants, tile port and error port mostly stalled
    grant_rate = 15;
    rsp_rate   = 20;
    err_rate   = 10;
    link_rate  = 40;
    scenario("slow consumers", SEED_SLOW, 1000);
    grant_rate = 70;
    rsp_rate   = 80;
    err_rate   = 50;
    link_rate  = 80;

    // Regulated: half a flit per cycle, burst 16, saturating load
    begin
      int start;
      int spent [NIS];
      int span;
      set_cfg(1'b0, 1'b1, 1'b1, 16'h0080, 16);
      repeat (4) @(posedge clk);
      req_rate = 100;
      for (int n = 0; n < NIS; n++) spent[n] = charged[n];
      start = cycle;
      scenario("regulated", SEED_REGUL, 1500);
      span = cycle - start;
      for (int n = 0; n < NIS; n++) begin
        int used;
        used = charged[n] - spent[n];
        check(used <= 16 + span / 2 + 6, $sformatf(
              "ni%0d regulator let %0d flits through in %0d cycles", n, used, span));
        check(used >= span * 95 / 200 - 16, $sformatf(
              "ni%0d regulator held back too much: %0d flits in %0d cycles", n, used, span));
        $display("ni%0d regulated: %0d flits charged in %0d cycles", n, used, span);
      end
      req_rate = 60;
      set_cfg(1'b0, 1'b1, 1'b0, 0, 0);
      repeat (4) @(posedge clk);
    end

    // Burst below the cost of a 64-byte request: a quarter flit per cycle,
    // burst 2, and every request still leaves
    begin
      int start;
      int spent [NIS];
      int span;
      set_cfg(1'b0, 1'b1, 1'b1, 16'h0040, 2);
      repeat (4) @(posedge clk);
      req_rate = 100;
      for (int n = 0; n < NIS; n++) spent[n] = charged[n];
      start = cycle;
      scenario("small burst", SEED_BURST, 400);
      span = cycle - start;
      for (int n = 0; n < NIS; n++) begin
        int used;
        used = charged[n] - spent[n];
        check(used <= 2 + span / 4 + 6, $sformatf(
              "ni%0d small burst let %0d flits through in %0d cycles", n, used, span));
        check(used >= span * 95 / 400 - 8, $sformatf(
              "ni%0d small burst held back too much: %0d flits in %0d cycles", n, used, span));
        $display("ni%0d small burst: %0d flits charged in %0d cycles", n, used, span);
      end
      req_rate = 60;
      set_cfg(1'b0, 1'b1, 1'b0, 0, 0);
      repeat (4) @(posedge clk);
    end

    // Two remote partitions saturating tile 1's response link, weights 2 and 4
    begin
      int  start_share[NK_PARTS];
      int  got1;
      int  got3;
      int  wait_start;
      real fraction;
      void'($urandom(SEED_WEIGHT));
      set_cfg(1'b0, 1'b1, 1'b0, 0, 0);
      cfg[3*NK_CFG_PART_W+NK_CFG_P_VC] = 1'b1;
      fake_level = 1;
      repeat (4) @(posedge clk);
      req_rate   = 100;
      rsp_rate   = 100;
      grant_rate = 100;
      link_rate  = 100;
      share_mode = 1'b1;
      fake_on    = 1'b1;
      target[0]  = issued[0] + 100000;
      target[1]  = issued[1];
      traffic_on = 1'b1;
      repeat (500) @(posedge clk);
      for (int p = 0; p < NK_PARTS; p++) start_share[p] = share[p];
      repeat (4096) @(posedge clk);
      got1 = share[1] - start_share[1];
      got3 = share[3] - start_share[3];
      fraction = real'(got3) / real'(got1 + got3);
      $display(
          "weighted share over 4096 cycles: partition 1 %0d flits, partition 3 %0d flits, fraction %0.3f",
          got1, got3, fraction);
      check(fraction > 0.667 - 0.05 && fraction < 0.667 + 0.05, $sformatf(
            "weighted response share %0.3f, expected 0.667", fraction));
      check(got1 + got3 > 4096 * 9 / 10, $sformatf(
            "response link carried only %0d flits", got1 + got3));
      fake_on = 1'b0;
      target[0] = issued[0];
      wait_start = cycle;
      while ((outstanding != 0 || fake_busy.or() != 0) && cycle - wait_start < STALL)
      @(posedge clk);
      check(outstanding == 0 && fake_busy.or() == 0, "weighted share traffic did not drain");
      traffic_on = 1'b0;
      share_mode = 1'b0;
      req_rate   = 60;
      rsp_rate   = 80;
      grant_rate = 70;
      link_rate  = 80;
      set_cfg(1'b0, 1'b1, 1'b0, 0, 0);
      repeat (4) @(posedge clk);
    end

    // Two partitions at one home, reads of every size, so responses of one
    // cycle share a row of the home's response RAM
    begin
      int together;
      int wait_start;
      void'($urandom(SEED_ROWS));
      set_cfg(1'b0, 1'b1, 1'b0, 0, 0);
      cfg[3*NK_CFG_PART_W+NK_CFG_P_VC] = 1'b1;
      fake_level = 1;
      repeat (4) @(posedge clk);
      req_rate   = 35;
      grant_rate = 100;
      link_rate  = 100;
      fake_mixed = 1'b1;
      fake_on    = 1'b1;
      together   = arrivals_together;
      scenario("two partitions at one home", SEED_ROWS, 3000);
      fake_on = 1'b0;
      wait_start = cycle;
      while (fake_busy.or() != 0 && cycle - wait_start < STALL) @(posedge clk);
      check(fake_busy.or() == 0, "edge requester traffic did not drain");
      together = arrivals_together - together;
      $display("two partitions at one home: %0d cycles with two responses together", together);
      check(together > 50, $sformatf("only %0d cycles with two responses together", together));
      fake_mixed = 1'b0;
      req_rate   = 60;
      grant_rate = 70;
      link_rate  = 80;
      set_cfg(1'b0, 1'b1, 1'b0, 0, 0);
      repeat (4) @(posedge clk);
    end

    // Reset in mid-traffic, then traffic in the first cycle after release
    begin
      void'($urandom(SEED_RESET));
      req_rate = 100;
      for (int n = 0; n < NIS; n++) target[n] = issued[n] + 100000;
      traffic_on = 1'b1;
      repeat (700) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      clear_scoreboard();
      sync_reference();
      for (int n = 0; n < NIS; n++) target[n] = issued[n] + 1500;
      @(negedge clk);
      rst_n = 1'b1;
      drain("reset under traffic");
      traffic_on = 1'b0;
      req_rate   = 60;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "nk_ni loopback test failed");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("[%0d] watchdog expired", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "nk_ni loopback test hung");
    end
  end

endmodule
