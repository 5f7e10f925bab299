// ============================================================================
// nk_part_tb.sv : nk_part testbench for decode, commit and access rules
// ============================================================================

module nk_part_tb;

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam int REPORTERS = 17;
  localparam int WATCHDOG = 40000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned SEED_DELAYS = 32'h7061_7274;

  // ==========================================================================
  // Design and environment
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [            15:0] awaddr;
  logic                    awvalid;
  logic                    awready;
  logic [            31:0] wdata;
  logic [             3:0] wstrb;
  logic                    wvalid;
  logic                    wready;
  logic [             1:0] bresp;
  logic                    bvalid;
  logic                    bready;
  logic [            15:0] araddr;
  logic                    arvalid;
  logic                    arready;
  logic [            31:0] rdata;
  logic [             1:0] rresp;
  logic                    rvalid;
  logic                    rready;
  logic                    in_flit_valid;
  logic [           142:0] in_flit;
  logic                    in_credit_valid;
  logic [             1:0] in_credit_vc;
  logic                    out_flit_valid;
  logic [           142:0] out_flit;
  logic                    out_credit_valid;
  logic [             1:0] out_credit_vc;
  logic [    NK_CFG_W-1:0] cfg;
  logic [            15:0] mtip;
  logic [            15:0] msip;
  logic [            15:0] meip;
  logic [            15:0] barrier_evt;
  logic [           639:0] boot_addr;
  logic [            15:0] fetch_en;
  logic [            15:0] hold;
  logic [            15:0] icache_inv;
  logic [            15:0] held;
  logic                    lhm_hold;
  logic [             4:0] lhm_irq_set;
  logic [            31:0] hist_rdptr;
  logic                    lhm_reg_valid;
  logic                    lhm_reg_write;
  logic [            15:0] lhm_reg_addr;
  logic [            31:0] lhm_reg_wdata;
  logic [             3:0] lhm_reg_wstrb;
  logic [   REPORTERS-1:0] rep_valid;
  logic [   REPORTERS-1:0] rep_ready;
  logic [ REPORTERS*2-1:0] rep_kind;
  logic [ REPORTERS*4-1:0] rep_op;
  logic [ REPORTERS*5-1:0] rep_node;
  logic [ REPORTERS*2-1:0] rep_part;
  logic [REPORTERS*40-1:0] rep_addr;
  logic [             3:0] axi_busy;
  logic                    irq;
  logic [            15:0] tile_busy;
  logic                    dram_wait;
  int                      dram_left;

  // One DRAM request of partition 1 from tile 6. As nk_axi issues it, it
  // waits while the active quota of its partition allows no ID, and then
  // completes after a round trip.
  localparam int DRAM_TRIP = 30;

  always @(posedge clk) begin
    if (dram_wait && cfg[NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W] != 0) begin
      if (dram_left == 0) dram_wait <= 1'b0;
      else dram_left <= dram_left - 1;
    end
  end

  assign held = hold & ~tile_busy & ~(dram_wait ? 16'h0040 : 16'h0000);

  nk_part dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .s_axil_awaddr_i   (awaddr),
      .s_axil_awprot_i   (3'd0),
      .s_axil_awvalid_i  (awvalid),
      .s_axil_awready_o  (awready),
      .s_axil_wdata_i    (wdata),
      .s_axil_wstrb_i    (wstrb),
      .s_axil_wvalid_i   (wvalid),
      .s_axil_wready_o   (wready),
      .s_axil_bresp_o    (bresp),
      .s_axil_bvalid_o   (bvalid),
      .s_axil_bready_i   (bready),
      .s_axil_araddr_i   (araddr),
      .s_axil_arprot_i   (3'd0),
      .s_axil_arvalid_i  (arvalid),
      .s_axil_arready_o  (arready),
      .s_axil_rdata_o    (rdata),
      .s_axil_rresp_o    (rresp),
      .s_axil_rvalid_o   (rvalid),
      .s_axil_rready_i   (rready),
      .in_flit_valid_i   (in_flit_valid),
      .in_flit_i         (in_flit),
      .in_credit_valid_o (in_credit_valid),
      .in_credit_vc_o    (in_credit_vc),
      .out_flit_valid_o  (out_flit_valid),
      .out_flit_o        (out_flit),
      .out_credit_valid_i(out_credit_valid),
      .out_credit_vc_i   (out_credit_vc),
      .cfg_o             (cfg),
      .mtip_o            (mtip),
      .msip_o            (msip),
      .meip_o            (meip),
      .barrier_evt_o     (barrier_evt),
      .boot_addr_o       (boot_addr),
      .fetch_en_o        (fetch_en),
      .hold_o            (hold),
      .icache_inv_o      (icache_inv),
      .held_i            (held),
      .lhm_hold_o        (lhm_hold),
      .lhm_held_i        (1'b1),
      .lhm_irq_set_i     (lhm_irq_set),
      .hist_rdptr_o      (hist_rdptr),
      .hist_wrptr_i      (32'h0000_0042),
      .lhm_reg_valid_o   (lhm_reg_valid),
      .lhm_reg_write_o   (lhm_reg_write),
      .lhm_reg_addr_o    (lhm_reg_addr),
      .lhm_reg_wdata_o   (lhm_reg_wdata),
      .lhm_reg_wstrb_o   (lhm_reg_wstrb),
      .lhm_reg_ready_i   (1'b1),
      .lhm_reg_rdata_i   (32'hdead_beef),
      .lhm_reg_err_i     (1'b1),
      .err_valid_i       (rep_valid),
      .err_ready_o       (rep_ready),
      .err_kind_i        (rep_kind),
      .err_op_i          (rep_op),
      .err_node_i        (rep_node),
      .err_part_i        (rep_part),
      .err_addr_i        (rep_addr),
      .axi_busy_i        (axi_busy | {2'b00, dram_wait, 1'b0}),
      .irq_o             (irq)
  );

  // ==========================================================================
  // Checking
  // ==========================================================================

  int unsigned rng_state = SEED_DELAYS;
  int          checks;
  int          errors;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("[%0d] FAIL %s", cycle, msg);
    end
  endfunction

  // ==========================================================================
  // AXI4-Lite master
  // ==========================================================================

  task automatic axil_write(logic [15:0] a, logic [31:0] d, logic [3:0] s, output logic [1:0] resp);
    repeat (rnd() % 3) @(posedge clk);
    awaddr  <= a;
    wdata   <= d;
    wstrb   <= s;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    do @(posedge clk); while (!(awvalid && awready));
    check(wready, "AW and W not taken together");
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    repeat (rnd() % 3) @(posedge clk);
    bready <= 1'b1;
    do @(posedge clk); while (!bvalid);
    resp = bresp;
    bready <= 1'b0;
  endtask

  int read_cycle;

  task automatic axil_read(logic [15:0] a, output logic [31:0] d, output logic [1:0] resp);
    repeat (rnd() % 3) @(posedge clk);
    araddr  <= a;
    arvalid <= 1'b1;
    do @(posedge clk); while (!(arvalid && arready));
    read_cycle = cycle;
    arvalid <= 1'b0;
    repeat (rnd() % 3) @(posedge clk);
    rready <= 1'b1;
    do @(posedge clk); while (!rvalid);
    d = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  task automatic wr(logic [15:0] a, logic [31:0] d);
    logic [1:0] resp;
    axil_write(a, d, 4'hf, resp);
    check(resp == OKAY, $sformatf("write %h answered %0d", a, resp));
  endtask

  task automatic expect_rd(logic [15:0] a, logic [31:0] want, logic [1:0] want_resp = OKAY);
    logic [31:0] d;
    logic [ 1:0] resp;
    axil_read(a, d, resp);
    check(resp == want_resp && d == want, $sformatf(
          "read %h = %h/%0d, expected %h/%0d", a, d, resp, want, want_resp));
  endtask

  // ==========================================================================
  // Hart accesses over the mesh link
  // ==========================================================================

  int           in_credits[4];
  logic [142:0] rx_flits  [$];
  logic [  3:0] next_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_credits = '{4, 4, 4, 4};
      out_credit_valid <= 1'b0;
    end else begin
      if (in_credit_valid) in_credits[in_credit_vc]++;
      out_credit_valid <= out_flit_valid;
      out_credit_vc <= {out_flit[NK_F_VNET], out_flit[NK_F_VC]};
      if (out_flit_valid) rx_flits.push_back(out_flit);
    end
  end

  task automatic send_flit(logic [142:0] f);
    int idx;
    idx = {f[NK_F_VNET], f[NK_F_VC]};
    while (in_credits[idx] == 0) @(posedge clk);
    in_credits[idx]--;
    in_flit <= f;
    in_flit_valid <= 1'b1;
    @(posedge clk);
    in_flit_valid <= 1'b0;
  endtask

  // One request from node (x code, y), with a head and a tail flit for 16 bytes
  task automatic hart_access_node(logic [2:0] x, logic [1:0] y, logic [1:0] part, logic [3:0] op,
                                  logic [2:0] size, logic [15:0] offset, logic [63:0] data,
                                  output logic [63:0] rdata_out);
    logic [142:0] f;
    logic [ 63:0] hdr;
    logic [  3:0] tag;
    int           waited;
    int           want_flits;

    tag = next_tag++;
    hdr = '0;
    hdr[NK_H_OP_LSB+:4] = op;
    hdr[NK_H_SIZE_LSB+:3] = size;
    hdr[NK_H_PART_LSB+:2] = part;
    hdr[NK_H_TAG_LSB+:4] = tag;
    hdr[NK_H_SRCX_LSB+:3] = x;
    hdr[NK_H_SRCY_LSB+:2] = y;
    hdr[NK_H_ADDR_LSB+:40] = NK_CTRL_BASE + 40'(offset);
    f = '0;
    f[NK_F_VNET] = NK_VNET_REQ;
    f[NK_F_VC] = 1'b0;
    f[NK_F_DSTX_LSB+:3] = NK_X_EAST;
    f[NK_F_DSTY_LSB+:2] = NK_Y_PART;
    if (size >= NK_SZ_16) begin
      f[NK_F_TYPE_LSB+:2] = NK_FT_HEAD;
      f[127:0] = {64'hffff, hdr};
      send_flit(f);
      f[NK_F_TYPE_LSB+:2] = NK_FT_TAIL;
      f[127:0] = {data, data};
      send_flit(f);
    end else begin
      f[NK_F_TYPE_LSB+:2] = NK_FT_SINGLE;
      f[127:0] = {data, hdr};
      send_flit(f);
    end

    want_flits = (op == NK_OP_WRITE || size <= 3) ? 1 : (size == 4) ? 2 : (size == 5) ? 3 : 5;
    waited = 0;
    while (rx_flits.size() < want_flits && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(rx_flits.size() == want_flits, $sformatf(
          "response to %h has %0d flits", offset, rx_flits.size()));
    rdata_out = '0;
    if (rx_flits.size() != 0) begin
      f = rx_flits[0];
      check(
          f[NK_H_OP_LSB +: 4] == ((op == NK_OP_WRITE) ? NK_RSP_ACK : NK_RSP_DATA) &&
            f[NK_H_TAG_LSB +: 4] == tag && f[NK_H_PART_LSB +: 2] == part && f[NK_H_SIZE_LSB +: 3] == size &&
            f[NK_H_SRCX_LSB +: 3] == NK_X_EAST && f[NK_H_SRCY_LSB +: 2] == NK_Y_PART &&
            f[NK_H_STATUS_LSB +: 2] == NK_ST_OK && f[NK_F_VNET] == NK_VNET_RSP &&
            f[NK_F_DSTX_LSB +: 3] == x && f[NK_F_DSTY_LSB +: 2] == y,
          $sformatf("response header %h to offset %h", f[63:0], offset));
      rdata_out = f[127:64];
      for (int k = 1; k < rx_flits.size(); k++)
      rdata_out = rdata_out | rx_flits[k][63:0] | rx_flits[k][127:64];
    end
    rx_flits.delete();
  endtask

  task automatic hart_access(int h, logic [3:0] op, logic [2:0] size, logic [15:0] offset,
                             logic [63:0] data, output logic [63:0] rdata_out);
    hart_access_node(3'(h % 4 + 1), 2'(h / 4), hart_part[h], op, size, offset, data, rdata_out);
  endtask

  logic [1:0] hart_part[16];

  // Error log entries expected from disallowed accesses
  int expected_log;

  task automatic disallowed(int h, logic [3:0] op, logic [2:0] size, logic [15:0] offset,
                            logic [63:0] data);
    logic [63:0] d;
    hart_access(h, op, size, offset, data, d);
    check(d == 0, $sformatf("disallowed access %h by hart %0d read %h", offset, h, d));
    expected_log++;
  endtask

  task automatic pop_log(int count);
    for (int i = 0; i < count; i++) wr(NK_CR_ERR_POP, 0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [63:0] d64;
  logic [31:0] d32;
  logic [ 1:0] resp;
  int          copy_cycle;
  int          inv_cycle;
  int          drop_cycle;
  int          event_count[16];

  always @(posedge clk) begin
    for (int h = 0; h < 16; h++) if (barrier_evt[h]) event_count[h]++;
  end

  initial begin
    checks = 0;
    errors = 0;
    next_tag = 0;
    expected_log = 0;
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    in_flit_valid = 0;
    in_flit = '0;
    out_credit_vc = '0;
    tile_busy = '0;
    dram_wait = 1'b0;
    dram_left = 0;
    lhm_irq_set = '0;
    rep_valid = '0;
    rep_kind = '0;
    rep_op = '0;
    rep_node = '0;
    rep_part = '0;
    rep_addr = '0;
    axi_busy = '0;
    for (int h = 0; h < 16; h++) begin
      hart_part[h]   = 0;
      event_count[h] = 0;
    end

    // Ready low in reset, then an access in the first cycle after release
    repeat (3) @(posedge clk);
    check(!awready && !wready && !arready, "ready during reset");
    awaddr  <= NK_CR_ID;
    wdata   <= 32'h0;
    wstrb   <= 4'hf;
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    @(posedge clk);
    check(!awready && !wready, "ready during reset");
    rst_n <= 1'b1;
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b1;
    do @(posedge clk); while (!bvalid);
    check(bresp == OKAY, "write to ID in the first cycle after reset");
    bready <= 1'b0;

    // ------------------------------------------------------------ reset values and decode
    expect_rd(NK_CR_ID, NK_ID_VALUE);
    expect_rd(NK_CR_STATUS, 0);
    expect_rd(NK_CR_BOOT_ADDR + 16'h0008 * 16'd7, 32'h8000_0000);
    expect_rd(NK_CR_BOOT_ADDR + 16'h0008 * 16'd7 + 16'h4, 0);
    expect_rd(NK_CR_PART_SHADOW + 16'h0004, 32'h0fff_ffff);
    expect_rd(NK_CR_PART_SHADOW + 16'h0008, 7);
    expect_rd(NK_CR_PART_SHADOW + 16'h0118, 0);
    expect_rd(NK_CR_PART_SHADOW + 16'h0380, 1);
    expect_rd(NK_CR_PART_SHADOW + 16'h0394, 16);
    expect_rd(NK_CR_ACTIVE + 16'h0104, 32'h0fff_ffff);
    expect_rd(NK_CR_ACTIVE + 16'h0294, 16);
    check(
        cfg[NK_WIN_LIMIT_LSB +: 28] == 28'hfff_ffff && cfg[NK_WIN_PERM_LSB +: 3] == 3'b111 &&
          cfg[NK_CFG_P_QUOTA_LSB +: 7] == 16 && cfg[NK_CFG_TILE_PART_LSB +: 32] == 0,
        "reset table on cfg_o");
    expect_rd(16'h0008, 0, SLVERR);
    expect_rd(16'h110c, 0, SLVERR);
    expect_rd(16'h119c, 0, SLVERR);
    expect_rd(16'h2008, 0, SLVERR);
    expect_rd(16'h3000, 0, SLVERR);
    expect_rd(16'h8000, 0, SLVERR);
    axil_write(16'h0030, 32'h1, 4'hf, resp);
    check(resp == SLVERR, "write to an unmapped offset");
    axil_write(16'hfffc, 32'h1, 4'hf, resp);
    check(resp == SLVERR, "write to the monitor range without nk_lhm");
    expect_rd(NK_CR_ID, NK_ID_VALUE);

    // Byte strobes and read-write registers
    axil_write(NK_CR_PRESCALE, 32'haabb_ccdd, 4'b0101, resp);
    expect_rd(NK_CR_PRESCALE, 32'h00bb_00dd);
    wr(NK_CR_PRESCALE, 0);
    wr(NK_CR_BOOT_ADDR + 16'h0008 * 16'd3, 32'h1234_5677);
    wr(NK_CR_BOOT_ADDR + 16'h0008 * 16'd3 + 16'h4, 32'h0000_00a5);
    expect_rd(NK_CR_BOOT_ADDR + 16'h0008 * 16'd3, 32'h1234_5674);
    check(boot_addr[3*40+:40] == 40'ha5_1234_5674, "boot_addr_o of hart 3");
    wr(NK_CR_FETCH_EN, 32'h0000_8001);
    check(fetch_en == 16'h8001, "fetch_en_o");
    wr(NK_CR_BARRIER_MASK + 16'h4, 32'h0000_0007);
    expect_rd(NK_CR_BARRIER_MASK + 16'h4, 7);

    // ------------------------------------------------------------ commit
    wr(NK_CR_TILE_PART, 32'h0000_1800);
    wr(NK_CR_PART_SHADOW + 16'h0280, 7);
    wr(NK_CR_PART_SHADOW + 16'h0210, 32'h0000_1000);
    wr(NK_CR_PART_SHADOW + 16'h0214, 32'h0000_1fff);
    wr(NK_CR_PART_SHADOW + 16'h0218, 3);
    expect_rd(NK_CR_ACTIVE, 0);
    check(cfg[NK_CFG_TILE_PART_LSB+:32] == 0, "shadow write reached cfg_o");

    tile_busy = 16'h0020;
    wr(NK_CR_COMMIT, 32'h4);
    check(hold == 16'h0020 && !lhm_hold, $sformatf("hold %h for a commit of partition 2", hold));
    expect_rd(NK_CR_STATUS, 1);
    wr(NK_CR_COMMIT, 32'h2);
    repeat (20) @(posedge clk);
    check(cfg[NK_CFG_TILE_PART_LSB+:32] == 0 && icache_inv == 0, "copy before the tile was held");
    tile_busy  = 0;
    copy_cycle = -1;
    inv_cycle  = -1;
    drop_cycle = -1;
    for (int t = 0; t < 40; t++) begin
      @(posedge clk);
      if (copy_cycle < 0 && cfg[NK_CFG_TILE_PART_LSB+:32] != 0) copy_cycle = t;
      if (icache_inv != 0) begin
        check(icache_inv == 16'h0020 && inv_cycle < 0, $sformatf("icache_inv %h", icache_inv));
        inv_cycle = t;
      end
      if (drop_cycle < 0 && hold == 0) drop_cycle = t;
    end
    check(copy_cycle >= 0 && inv_cycle >= copy_cycle + 4 && drop_cycle >= inv_cycle + 1, $sformatf(
          "commit steps at %0d, %0d, %0d", copy_cycle, inv_cycle, drop_cycle));
    check(cfg[NK_CFG_TILE_PART_LSB+:32] == 32'h0000_0800, $sformatf(
          "active TILE_PART %h", cfg[NK_CFG_TILE_PART_LSB+:32]));
    check(cfg[2*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:8] == 7, "partition 2 weight copied");
    check(cfg[2*NK_CFG_PART_W+NK_CFG_WIN_W+NK_WIN_PERM_LSB+:3] == 3, "partition 2 window 1 copied");
    expect_rd(NK_CR_COMMIT_STAT, 32'h0001_0040);
    expect_rd(NK_CR_ACTIVE, 32'h0000_0800);
    hart_part[5] = 2;

    // A second commit waits for nk_axi of partition 1
    axi_busy = 4'b0010;
    wr(NK_CR_COMMIT, 32'h2);
    check(hold == 16'h0040, $sformatf("hold %h for a commit of partition 1", hold));
    repeat (20) @(posedge clk);
    check(cfg[NK_CFG_TILE_PART_LSB+:32] == 32'h0000_0800, "copy while nk_axi was busy");
    axi_busy = 0;
    repeat (20) @(posedge clk);
    check(cfg[NK_CFG_TILE_PART_LSB+:32] == 32'h0000_1800 && hold == 0, "second commit");
    expect_rd(NK_CR_COMMIT_STAT, 32'h0002_0020);
    hart_part[6] = 1;

    // ------------------------------------------------------------ hart-visible registers
    wr(NK_CR_MTIME_HI, 32'h0000_0001);
    wr(NK_CR_MTIME_LO, 32'h0000_1000);
    hart_access(9, NK_OP_READ, NK_SZ_8, NK_HR_MTIME, 0, d64);
    check(d64 >= 64'h1_0000_1000 && d64 < 64'h1_0000_1100, $sformatf("MTIME read %h", d64));
    hart_access(5, NK_OP_READ, NK_SZ_4, NK_HR_MTIME + 16'h4, 0, d64);
    check(d64 == 64'h0000_0001_0000_0000, $sformatf("MTIME high half %h", d64));

    // Timer of hart 3, set from mtime by hart 3 itself
    hart_access(3, NK_OP_READ, NK_SZ_8, NK_HR_MTIME, 0, d64);
    hart_access(3, NK_OP_WRITE, NK_SZ_8, NK_HR_MTIMECMP + 16'h18, d64 + 64'd60, d64);
    check(mtip[3] == 0, "mtip before the compare value");
    disallowed(4, NK_OP_WRITE, NK_SZ_8, NK_HR_MTIMECMP + 16'h18, 64'd0);
    repeat (80) @(posedge clk);
    check(mtip[3] == 1 && mtip[4] == 0, $sformatf("mtip %h after the compare value", mtip));
    hart_access(3, NK_OP_WRITE, NK_SZ_4, NK_HR_MTIMECMP + 16'h1c, 64'hffff_ffff_0000_0000, d64);
    repeat (3) @(posedge clk);
    check(mtip[3] == 0, "mtip after raising the high half");
    hart_access(3, NK_OP_READ, NK_SZ_4, NK_HR_MTIMECMP + 16'h1c, 0, d64);
    check(d64 == 64'hffff_ffff_0000_0000, $sformatf("MTIMECMP high half %h", d64));

    // Software interrupts inside and across partitions
    hart_access(1, NK_OP_WRITE, NK_SZ_4, NK_HR_MSIP + 16'h8, 64'h1, d64);
    check(msip == 16'h0004, $sformatf("msip %h after an IPI to hart 2", msip));
    hart_access(2, NK_OP_READ, NK_SZ_4, NK_HR_MSIP + 16'h8, 0, d64);
    check(d64 == 1, "MSIP of hart 2 read back");
    hart_access(2, NK_OP_WRITE, NK_SZ_4, NK_HR_MSIP + 16'h8, 64'h0, d64);
    disallowed(1, NK_OP_WRITE, NK_SZ_4, NK_HR_MSIP + 16'h14, 64'h1_0000_0000);
    check(msip == 0, $sformatf("msip %h after an IPI across partitions", msip));
    hart_access(5, NK_OP_WRITE, NK_SZ_4, NK_HR_MSIP + 16'h14, 64'h1_0000_0000, d64);
    check(msip == 16'h0020, "hart 5 sets its own MSIP");
    hart_access(5, NK_OP_WRITE, NK_SZ_4, NK_HR_MSIP + 16'h14, 64'h0, d64);

    // Barrier group 1 holds harts 0, 1 and 2
    hart_access(0, NK_OP_WRITE, NK_SZ_4, NK_HR_ARRIVE + 16'h4, 0, d64);
    hart_access(1, NK_OP_WRITE, NK_SZ_4, NK_HR_ARRIVE + 16'h4, 0, d64);
    hart_access(1, NK_OP_WRITE, NK_SZ_4, NK_HR_ARRIVE + 16'h4, 0, d64);
    disallowed(3, NK_OP_WRITE, NK_SZ_4, NK_HR_ARRIVE + 16'h4, 0);
    repeat (4) @(posedge clk);
    check(event_count[0] == 0, "barrier event before the last arrival");
    hart_access(2, NK_OP_WRITE, NK_SZ_4, NK_HR_ARRIVE + 16'h4, 0, d64);
    repeat (4) @(posedge clk);
    check(event_count[0] == 1 && event_count[1] == 1 && event_count[2] == 1 && event_count[3] == 0,
          "barrier event for the members only, once");

    // Safety partition registers and the other disallowed kinds
    hart_access(0, NK_OP_READ, NK_SZ_4, NK_HR_HIST_WRPTR, 0, d64);
    check(d64 == 64'h0000_0000_0000_0042 << 32, $sformatf("HIST_WRPTR %h", d64));
    hart_access(0, NK_OP_WRITE, NK_SZ_4, NK_HR_HIST_RDPTR, 64'h17, d64);
    check(hist_rdptr == 32'h17, "HIST_RDPTR written by the safety partition");
    disallowed(5, NK_OP_WRITE, NK_SZ_4, NK_HR_HIST_RDPTR, 64'h99);
    check(hist_rdptr == 32'h17, "HIST_RDPTR written from outside the safety partition");
    disallowed(6, NK_OP_READ, NK_SZ_4, NK_HR_SAFE_CAUSE, 0);
    disallowed(0, NK_OP_READ, NK_SZ_8, NK_HR_MSIP, 0);
    disallowed(0, NK_OP_AMOADD, NK_SZ_4, NK_HR_MSIP, 64'h1);
    disallowed(0, NK_OP_WRITE, NK_SZ_4, NK_HR_MTIME, 64'h1);
    disallowed(0, NK_OP_READ, NK_SZ_4, 16'h7000, 0);
    disallowed(0, NK_OP_WRITE, NK_SZ_16, NK_HR_MSIP, 64'h1);
    disallowed(0, NK_OP_READ, NK_SZ_64, NK_HR_MTIME, 0);
    disallowed(0, NK_OP_READ, NK_SZ_16, NK_HR_MTIME, 0);
    disallowed(0, NK_OP_READ, NK_SZ_32, NK_HR_MTIME, 0);
    hart_access_node(NK_X_EAST, 2'd1, 2'd0, NK_OP_READ, NK_SZ_8, NK_HR_MTIME, 0, d64);
    check(d64 == 0, "read from nk_lhm's node");
    expected_log++;
    check(msip == 0, "msip changed by a disallowed access");

    // ------------------------------------------------------------ error log
    expect_rd(NK_CR_ERR_STATUS,
              (expected_log > 8) ? {16'd0, 8'(expected_log - 8), 8'd8} : 32'(expected_log));
    expect_rd(NK_CR_ERR_INFO, {19'd0, 2'd0, 2'd1, 3'd1, 4'(NK_OP_WRITE), NK_ERR_HART_REG});
    expect_rd(NK_CR_ERR_ADDR_LO, NK_CTRL_BASE[31:0] + 32'h4018);
    expect_rd(NK_CR_IRQ_STATUS, 1);
    wr(NK_CR_IRQ_ENABLE, 1);
    repeat (2) @(posedge clk);
    check(irq == 1, "irq_o for a logged error");
    pop_log(8);
    expect_rd(NK_CR_ERR_STATUS, 0);
    expect_rd(NK_CR_IRQ_STATUS, 0);
    check(irq == 0, "irq_o after the log emptied");

    // Reports arriving together, with the round-robin pointer just past
    // nk_part's own slot, go in the order tile 0 to 15, then nk_axi
    @(posedge clk);
    rep_valid <= 17'h1_0408;
    rep_kind[3*2+:2] <= NK_ERR_WINDOW;
    rep_kind[10*2+:2] <= NK_ERR_WINDOW;
    rep_kind[16*2+:2] <= NK_ERR_BUS;
    rep_node[3*5+:5] <= 5'h04;
    rep_node[10*5+:5] <= 5'h13;
    rep_node[16*5+:5] <= 5'h00;
    rep_addr[3*40+:40] <= 40'hab_0000_0011;
    rep_addr[10*40+:40] <= 40'h22;
    rep_addr[16*40+:40] <= 40'h33;
    for (int t = 0; t < 10; t++) begin
      @(posedge clk);
      rep_valid <= rep_valid & ~rep_ready;
    end
    expect_rd(NK_CR_ERR_STATUS, 3);
    expect_rd(NK_CR_ERR_ADDR_LO, 32'h11);
    expect_rd(NK_CR_ERR_ADDR_HI, 32'hab);
    pop_log(1);
    expect_rd(NK_CR_ERR_ADDR_LO, 32'h22);
    pop_log(1);
    expect_rd(NK_CR_ERR_ADDR_LO, 32'h33);
    expect_rd(NK_CR_ERR_INFO, {19'd0, 2'd0, 5'h00, 4'd0, NK_ERR_BUS});
    pop_log(1);

    // Overflow counts and drops
    for (int k = 0; k < 11; k++) begin
      @(posedge clk);
      rep_valid <= 17'h0_0001;
      rep_addr[0+:40] <= 40'(k);
      @(posedge clk);
      while (!rep_ready[0]) @(posedge clk);
      rep_valid <= 0;
    end
    @(posedge clk);
    rep_valid <= 0;
    expect_rd(NK_CR_ERR_STATUS, 32'h0000_0308);
    pop_log(1);
    expect_rd(NK_CR_ERR_STATUS, 32'h0000_0007);
    expect_rd(NK_CR_ERR_ADDR_LO, 1);
    pop_log(7);

    // Tiles 0 to 15 report without pause and nk_axi still gets its turn
    begin
      int          waited;
      logic [15:0] tile_served;
      @(posedge clk);
      rep_valid <= 17'h0_ffff;
      for (int t = 0; t < 16; t++) rep_addr[t*40+:40] <= 40'(16'h100 + t);
      repeat (6) @(posedge clk);
      rep_valid[16] <= 1'b1;
      rep_addr[16*40+:40] <= 40'h44;
      tile_served = '0;
      waited = 0;
      @(posedge clk);
      while (!rep_ready[16] && waited < 200) begin
        tile_served |= rep_ready[15:0];
        @(posedge clk);
        waited++;
      end
      check(rep_ready[16] && waited <= 18, $sformatf(
            "nk_axi report taken after %0d cycles of tile reports", waited));
      rep_valid[16] <= 1'b0;
      for (int t = 0; t < 20; t++) begin
        tile_served |= rep_ready[15:0];
        @(posedge clk);
      end
      check(tile_served == 16'hffff, $sformatf("tiles served %h", tile_served));
      for (int t = 0; t < 40; t++) begin
        @(posedge clk);
        rep_valid <= rep_valid & ~rep_ready;
      end
      axil_read(NK_CR_ERR_STATUS, d32, resp);
      check(d32[3:0] == 8 && d32[15:8] != 0, $sformatf("ERR_STATUS %h after the report storm", d32));
      pop_log(8);
      expect_rd(NK_CR_ERR_STATUS, 0);
    end

    // Sticky sources, the safety partition's interrupt and both clears
    wr(NK_CR_SAFE_ENABLE, 32'h2);
    @(posedge clk);
    lhm_irq_set <= 5'b00001;
    @(posedge clk);
    lhm_irq_set <= 5'b00000;
    repeat (3) @(posedge clk);
    check(meip == 16'hff9f, $sformatf("meip %h for the safety partition", meip));
    hart_access(0, NK_OP_READ, NK_SZ_4, NK_HR_SAFE_CAUSE, 0, d64);
    check(d64 == 2, $sformatf("SAFE_CAUSE %h", d64));
    hart_access(7, NK_OP_WRITE, NK_SZ_4, NK_HR_SAFE_CLEAR, 64'h2 << 32, d64);
    repeat (3) @(posedge clk);
    check(meip == 0, "meip after SAFE_CLEAR");
    @(posedge clk);
    lhm_irq_set <= 5'b01000;
    @(posedge clk);
    lhm_irq_set <= 5'b00000;
    expect_rd(NK_CR_IRQ_STATUS, 32'h10);
    axil_write(NK_CR_IRQ_STATUS, 32'h10, 4'h1, resp);
    expect_rd(NK_CR_IRQ_STATUS, 0);

    // Lane health interrupt: only the safety partition (0 here) reads its
    // cause, clears it and moves the history read pointer
    @(posedge clk);
    lhm_irq_set <= 5'b00001;
    @(posedge clk);
    lhm_irq_set <= 5'b00000;
    repeat (3) @(posedge clk);
    check(meip == 16'hff9f, $sformatf("meip %h for FENCED", meip));
    disallowed(5, NK_OP_WRITE, NK_SZ_4, NK_HR_SAFE_CLEAR, 64'h2 << 32);
    disallowed(6, NK_OP_READ, NK_SZ_4, NK_HR_SAFE_CAUSE, 0);
    disallowed(5, NK_OP_READ, NK_SZ_4, NK_HR_HIST_RDPTR, 0);
    disallowed(6, NK_OP_WRITE, NK_SZ_4, NK_HR_HIST_RDPTR, 64'h55);
    disallowed(5, NK_OP_READ, NK_SZ_4, NK_HR_HIST_WRPTR, 0);
    disallowed(4, NK_OP_WRITE, NK_SZ_4, NK_HR_HIST_WRPTR, 64'h5 << 32);
    disallowed(4, NK_OP_READ, NK_SZ_8, NK_HR_SAFE_CAUSE, 0);
    check(hist_rdptr == 32'h17, "HIST_RDPTR moved by a disallowed access");
    expect_rd(NK_CR_ERR_STATUS, 7);
    expect_rd(NK_CR_ERR_INFO, {19'd0, 2'd2, 2'd1, 3'd2, 4'(NK_OP_WRITE), NK_ERR_HART_REG});
    expect_rd(NK_CR_ERR_ADDR_LO, NK_CTRL_BASE[31:0] + 32'(NK_HR_SAFE_CLEAR));
    pop_log(7);
    expected_log = 0;
    expect_rd(NK_CR_IRQ_STATUS, 32'h2);
    hart_access(4, NK_OP_READ, NK_SZ_4, NK_HR_SAFE_CAUSE, 0, d64);
    check(d64 == 2, $sformatf("SAFE_CAUSE %h read by hart 4", d64));
    hart_access(4, NK_OP_READ, NK_SZ_4, NK_HR_HIST_RDPTR, 0, d64);
    check(d64 == 64'h17, $sformatf("HIST_RDPTR %h read back", d64));
    hart_access(12, NK_OP_WRITE, NK_SZ_4, NK_HR_HIST_RDPTR, 64'h42, d64);
    check(hist_rdptr == 32'h42, "HIST_RDPTR moved up to HIST_WRPTR by hart 12");
    hart_access(12, NK_OP_WRITE, NK_SZ_4, NK_HR_SAFE_CLEAR, 64'h2 << 32, d64);
    repeat (3) @(posedge clk);
    expect_rd(NK_CR_IRQ_STATUS, 0);
    expect_rd(NK_CR_ERR_STATUS, 0);
    check(meip == 0, "meip after hart 12 cleared FENCED");

    // Untested-lane interrupt: sticky, enabled apart for the safety harts
    // and irq_o, cleared through either port
    wr(NK_CR_SAFE_ENABLE, 32'h20);
    wr(NK_CR_IRQ_ENABLE, 32'h20);
    @(posedge clk);
    lhm_irq_set <= 5'b10000;
    @(posedge clk);
    lhm_irq_set <= 5'b00000;
    repeat (3) @(posedge clk);
    check(meip == 16'hff9f && irq == 1, $sformatf("meip %h irq_o %b for UNTESTED", meip, irq));
    expect_rd(NK_CR_IRQ_STATUS, 32'h20);
    hart_access(0, NK_OP_READ, NK_SZ_4, NK_HR_SAFE_CAUSE, 0, d64);
    check(d64 == 64'h20, $sformatf("SAFE_CAUSE %h for UNTESTED", d64));
    hart_access(7, NK_OP_WRITE, NK_SZ_4, NK_HR_SAFE_CLEAR, 64'h20 << 32, d64);
    repeat (3) @(posedge clk);
    check(meip == 0 && irq == 0, $sformatf("meip %h irq_o %b after SAFE_CLEAR of UNTESTED", meip, irq));
    expect_rd(NK_CR_IRQ_STATUS, 0);
    @(posedge clk);
    lhm_irq_set <= 5'b10000;
    @(posedge clk);
    lhm_irq_set <= 5'b00000;
    repeat (3) @(posedge clk);
    check(irq == 1, "irq_o for UNTESTED set again");
    axil_write(NK_CR_IRQ_STATUS, 32'h20, 4'h1, resp);
    repeat (3) @(posedge clk);
    check(meip == 0 && irq == 0, "meip and irq_o after IRQ_STATUS cleared UNTESTED");
    expect_rd(NK_CR_IRQ_STATUS, 0);

    // The other sources' enables leave UNTESTED out
    wr(NK_CR_SAFE_ENABLE, 32'h1e);
    wr(NK_CR_IRQ_ENABLE, 32'h1f);
    @(posedge clk);
    lhm_irq_set <= 5'b10000;
    @(posedge clk);
    lhm_irq_set <= 5'b00000;
    repeat (3) @(posedge clk);
    check(meip == 0 && irq == 0, $sformatf("meip %h irq_o %b for UNTESTED not enabled", meip, irq));
    expect_rd(NK_CR_IRQ_STATUS, 32'h20);
    hart_access(12, NK_OP_WRITE, NK_SZ_4, NK_HR_SAFE_CLEAR, 64'h3f << 32, d64);
    repeat (2) @(posedge clk);
    expect_rd(NK_CR_IRQ_STATUS, 0);
    wr(NK_CR_IRQ_ENABLE, 32'h1);
    wr(NK_CR_SAFE_ENABLE, 32'h2);

    // ------------------------------------------------------------ prescaler
    wr(NK_CR_PRESCALE, 3);
    begin
      logic [31:0] first;
      int          first_cycle;
      int          advance;
      axil_read(NK_CR_MTIME_LO, first, resp);
      first_cycle = read_cycle;
      repeat (97) @(posedge clk);
      axil_read(NK_CR_MTIME_LO, d32, resp);
      advance = (read_cycle - first_cycle) / 4;
      check(int'(d32 - first) >= advance - 1 && int'(d32 - first) <= advance + 1, $sformatf(
            "mtime advanced %0d in %0d cycles at PRESCALE 3", d32 - first, read_cycle - first_cycle
            ));
    end
    wr(NK_CR_PRESCALE, 0);

    // ------------------------------------------------------------ other table fields
    wr(NK_CR_PART_SHADOW + 16'h0384, 32'h8000_1234);
    wr(NK_CR_PART_SHADOW + 16'h0388, 32'h0000_0040);
    wr(NK_CR_PART_SHADOW + 16'h038c, 32'h8000_0180);
    wr(NK_CR_PART_SHADOW + 16'h0390, 32'h0000_0020);
    wr(NK_CR_PART_SHADOW + 16'h0394, 32'h0000_0005);
    wr(NK_CR_PART_SHADOW + 16'h0398, 32'h0000_0001);
    expect_rd(NK_CR_PART_SHADOW + 16'h0384, 32'h8000_1234);
    expect_rd(NK_CR_PART_SHADOW + 16'h0394, 5);
    expect_rd(NK_CR_ACTIVE + 16'h0494, 16);
    wr(NK_CR_COMMIT, 32'h8);
    repeat (30) @(posedge clk);
    check(
        cfg[3*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:16] == 16'h1234 && cfg[3*NK_CFG_PART_W+NK_CFG_P_MEN] &&
          cfg[3*NK_CFG_PART_W+NK_CFG_P_MBURST_LSB+:16] == 16'h40 &&
          cfg[3*NK_CFG_PART_W+NK_CFG_P_PRATE_LSB+:16] == 16'h180 && cfg[3*NK_CFG_PART_W+NK_CFG_P_PEN] &&
          cfg[3*NK_CFG_PART_W+NK_CFG_P_PBURST_LSB+:16] == 16'h20 &&
          cfg[3*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:7] == 5 && cfg[3*NK_CFG_PART_W+NK_CFG_P_VC],
        "partition 3 fields copied");
    expect_rd(NK_CR_ACTIVE + 16'h0488, 32'h40);
    expect_rd(NK_CR_ACTIVE + 16'h048c, 32'h8000_0180);
    expect_rd(NK_CR_ACTIVE + 16'h0490, 32'h20);
    expect_rd(NK_CR_ACTIVE + 16'h0498, 1);

    // Moving the safety partition holds nk_lhm and moves meip
    wr(NK_CR_SAFETY_PART, 2);
    expect_rd(NK_CR_SAFETY_PART, 2);
    wr(NK_CR_COMMIT, 32'h4);
    check(lhm_hold && hold == 16'h0020, $sformatf(
          "holds %b %h for a safety partition commit", lhm_hold, hold));
    repeat (30) @(posedge clk);
    check(!lhm_hold && cfg[NK_CFG_SAFETY_LSB+:2] == 2, "safety partition committed");
    expect_rd(NK_CR_ACTIVE + 16'h0004, 2);
    hart_access(5, NK_OP_READ, NK_SZ_4, NK_HR_SAFE_CAUSE, 0, d64);
    disallowed(0, NK_OP_READ, NK_SZ_4, NK_HR_SAFE_CAUSE, 0);
    @(posedge clk);
    lhm_irq_set <= 5'b00010;
    @(posedge clk);
    lhm_irq_set <= 5'b00000;
    wr(NK_CR_SAFE_ENABLE, 32'h4);
    repeat (3) @(posedge clk);
    check(meip == 16'h0020, $sformatf("meip %h with partition 2 as the safety partition", meip));
    wr(NK_CR_IRQ_STATUS, 32'h4);
    pop_log(1);

    // A response-vnet flit sent to nk_part is dropped and its credit returned
    begin
      logic [142:0] f;
      f = '0;
      f[NK_F_VNET] = NK_VNET_RSP;
      f[NK_F_TYPE_LSB+:2] = NK_FT_SINGLE;
      send_flit(f);
      repeat (10) @(posedge clk);
      check(rx_flits.size() == 0 && in_credits[2] == 4, "stray response flit");
    end

    // ------------------------------------------------------------ settings that cannot hold a request
    wr(NK_CR_PART_SHADOW + 16'h0194, 0);
    expect_rd(NK_CR_PART_SHADOW + 16'h0194, 1);
    wr(NK_CR_PART_SHADOW + 16'h0194, 64);
    expect_rd(NK_CR_PART_SHADOW + 16'h0194, 64);
    wr(NK_CR_PART_SHADOW + 16'h0194, 32'h0000_0080);
    expect_rd(NK_CR_PART_SHADOW + 16'h0194, 1);
    wr(NK_CR_PART_SHADOW + 16'h0184, 32'h8000_0000);
    expect_rd(NK_CR_PART_SHADOW + 16'h0184, 32'h8000_0001);
    wr(NK_CR_PART_SHADOW + 16'h0184, 32'h0000_0000);
    expect_rd(NK_CR_PART_SHADOW + 16'h0184, 32'h0000_0000);
    axil_write(NK_CR_PART_SHADOW + 16'h0184, 32'h8000_0000, 4'b1000, resp);
    expect_rd(NK_CR_PART_SHADOW + 16'h0184, 32'h8000_0001);
    wr(NK_CR_PART_SHADOW + 16'h0184, 32'h8000_0200);
    axil_write(NK_CR_PART_SHADOW + 16'h0184, 32'h0000_0000, 4'b0011, resp);
    expect_rd(NK_CR_PART_SHADOW + 16'h0184, 32'h8000_0001);
    wr(NK_CR_PART_SHADOW + 16'h0184, 32'h0000_0000);
    wr(NK_CR_PART_SHADOW + 16'h018c, 32'h8000_0000);
    expect_rd(NK_CR_PART_SHADOW + 16'h018c, 32'h8000_0001);
    wr(NK_CR_PART_SHADOW + 16'h018c, 32'h0000_0000);
    expect_rd(NK_CR_PART_SHADOW + 16'h018c, 32'h0000_0000);

    // A quota of 0 committed for partition 1, a DRAM request of its tile 6,
    // then a commit that raises the quota
    wr(NK_CR_PART_SHADOW + 16'h0194, 0);
    wr(NK_CR_COMMIT, 32'h2);
    repeat (30) @(posedge clk);
    expect_rd(NK_CR_STATUS, 0);
    expect_rd(NK_CR_ACTIVE + 16'h0294, 1);
    dram_left = DRAM_TRIP;
    dram_wait = 1'b1;
    wr(NK_CR_PART_SHADOW + 16'h0194, 1);
    axil_read(NK_CR_COMMIT_STAT, d32, resp);
    begin
      int done_before;
      int start;
      int waited;
      done_before = int'(d32[31:16]);
      wr(NK_CR_COMMIT, 32'h2);
      start = cycle;
      do begin
        axil_read(NK_CR_STATUS, d32, resp);
        waited = cycle - start;
      end while (d32[0] && waited < 2000);
      check(!d32[0] && waited <= DRAM_TRIP + 30, $sformatf(
            "commit over a waiting DRAM request took %0d cycles", waited));
      axil_read(NK_CR_COMMIT_STAT, d32, resp);
      check(d32[0] == 1'b0 && int'(d32[31:16]) == done_before + 1, $sformatf(
            "COMMIT_STATUS %h after the commit", d32));
    end
    expect_rd(NK_CR_ACTIVE + 16'h0294, 1);
    check(!dram_wait, "DRAM request of partition 1 completed");
    wr(NK_CR_COMMIT, 32'h1);
    repeat (30) @(posedge clk);
    expect_rd(NK_CR_STATUS, 0);
    wr(NK_CR_PART_SHADOW + 16'h0194, 16);
    wr(NK_CR_COMMIT, 32'h2);
    repeat (30) @(posedge clk);
    expect_rd(NK_CR_ACTIVE + 16'h0294, 16);

    // ------------------------------------------------------------ reset during a commit
    tile_busy = 16'hffff;
    wr(NK_CR_TILE_PART, 32'h0);
    wr(NK_CR_COMMIT, 32'h1);
    check(hold != 0, "hold for the commit interrupted by reset");
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    @(posedge clk);
    check(
        hold == 0 && !awready && !arready && cfg[NK_CFG_TILE_PART_LSB +: 32] == 0 && mtip == 0 && irq == 0,
        "state during reset");
    rst_n <= 1'b1;
    tile_busy = 0;
    expect_rd(NK_CR_COMMIT_STAT, 0);
    expect_rd(NK_CR_ACTIVE + 16'h0180, 1);

    $display("nk_part: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "nk_part testbench failed");
    $finish;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("nk_part: %0d passed, %0d failed", checks - errors, errors + 1);
      $fatal(1, "watchdog expired");
    end
  end

endmodule
