// ============================================================================
// nk_tb_lhm.svh : nk_lhm setup and checks inside nk_tb_top
// ============================================================================
// Included in the body of nk_tb_top, next to the models of the clock
// controller (u_clkctl) and the temperature sensor (u_temp).

// ---------------------------------------------------------------- registers
localparam logic [15:0] CR_IRQ_STATUS = 16'h0020;
localparam logic [15:0] LR_CTRL = 16'h8000;
localparam logic [15:0] LR_PAT_COUNT = 16'h8008;
localparam logic [15:0] LR_TICK = 16'h800c;
localparam logic [15:0] LR_INTERVAL = 16'h8010;
localparam logic [15:0] LR_DEPTH = 16'h8014;
localparam logic [15:0] LR_CLEAN = 16'h8018;
localparam logic [15:0] LR_IDLE = 16'h801c;
localparam logic [15:0] LR_STEPS = 16'h8024;
localparam logic [15:0] LR_VISITS = 16'h802c;
localparam logic [15:0] LR_SKIPS = 16'h8030;
localparam logic [15:0] LR_LANE_CFG = 16'h8040;
localparam logic [15:0] LR_HIST_CTRL = 16'h8080;
localparam logic [15:0] LR_HIST_STATUS = 16'h8084;
localparam logic [15:0] LR_HIST_BASE_LO = 16'h8088;
localparam logic [15:0] LR_HIST_BASE_HI = 16'h808c;
localparam logic [15:0] LR_HIST_SIZE = 16'h8090;
localparam logic [15:0] LR_HIST_WRPTR = 16'h8094;
localparam logic [15:0] LR_HIST_DROP = 16'h809c;
localparam logic [15:0] LR_UNLISTED = 16'h80f0;
localparam logic [15:0] LR_REPO = 16'h9000;

localparam logic [31:0] LHM_MAP_IDENTITY = 32'h0000_0688;
localparam logic [31:0] LHM_SPARE_IRQS = 32'h0000_0016;
localparam logic [31:0] LHM_FIRST_TICK = 32'h0000_0123;
localparam int LHM_REPO_WORDS = 512;

// Offsets past the configuration space that .nk_lhm_expect may name: the
// rises of irq_o since the last reset, and irq_o at the end.
localparam int unsigned LHM_IRQ_RISES = 32'h0001_0000;
localparam int unsigned LHM_IRQ_LEVEL = 32'h0001_0004;
localparam int LHM_WAIT_LIMIT = 2000;

// The generic setups keep their history ring in the upper 64 KiB of tile
// 15, which no test program uses.
localparam logic [39:0] LHM_RING_BASE = 40'h00_101f_0000;
localparam logic [31:0] LHM_RING_SIZE = 32'd4096;

// ---------------------------------------------------------------- settings
// +lhm=aggressive or +lhm=shortest configures nk_lhm before every program
// start, with the repository of +lhm_repo=FILE (written by
// dv/tests/lhm_patterns.py). +lhm_reset_in_visit requires every reset in
// mid-run to fall inside a visit, +lhm_refusals checks refused register
// writes at the end, and +lhm_drain=0 leaves the history drain off.
string lhm_mode = "off";
string lhm_repo_file = "";
logic [63:0] lhm_repo[LHM_REPO_WORDS];
int lhm_repo_words = 0;
int lhm_pat_count = 0;
bit lhm_loaded = 0;
bit lhm_reset_in_visit = 0;
bit lhm_refusals = 0;
int lhm_drain = 1;
int unsigned lhm_errors = 0;

initial begin
  void'($value$plusargs("lhm=%s", lhm_mode));
  void'($value$plusargs("lhm_repo=%s", lhm_repo_file));
  lhm_reset_in_visit = $test$plusargs("lhm_reset_in_visit");
  lhm_refusals = $test$plusargs("lhm_refusals");
  void'($value$plusargs("lhm_drain=%d", lhm_drain));
  if (lhm_mode != "off" && lhm_mode != "aggressive" && lhm_mode != "shortest")
    $fatal(1, "nk_tb_lhm: unknown +lhm=%s", lhm_mode);
  if (lhm_mode != "off") lhm_read_repository();
end

// Patterns lie back to back, each 2 + HAS_A + HAS_B + HAS_C + HAS_D + HAS_E1
// + HAS_F words long, so the count follows from the control words. A
// control word has bits 23:22 clear, so the all-ones fill ends the list.
task automatic lhm_read_repository();
  int word = 0;
  foreach (lhm_repo[i]) lhm_repo[i] = '1;
  if (lhm_repo_file.len() == 0) $fatal(1, "nk_tb_lhm: +lhm=%s needs +lhm_repo=FILE", lhm_mode);
  $readmemh(lhm_repo_file, lhm_repo);
  while (word < LHM_REPO_WORDS && lhm_repo[word] != '1) begin
    logic [63:0] control = lhm_repo[word];
    word += 2 + int'(control[12]) + int'(control[13]) + int'(control[14]) + int'(control[15]) +
        int'(control[16]) + int'(control[21]);
    lhm_pat_count++;
  end
  lhm_repo_words = word;
  if (lhm_pat_count == 0 || word > LHM_REPO_WORDS)
    $fatal(1, "nk_tb_lhm: %s holds no usable patterns", lhm_repo_file);
  $display("nk_tb_lhm: %s: %0d patterns in %0d words", lhm_repo_file, lhm_pat_count, word);
endtask

// ---------------------------------------------------------------- port access
// Unlike axil_write and axil_read these return the response, so that a
// refused access can be checked.
task automatic lhm_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          output logic [31:0] rdata, output logic [1:0] resp);
  int waited = 0;
  @(negedge clk_i);
  if (write) begin
    s_axil_awaddr  = addr;
    s_axil_wdata   = wdata;
    s_axil_wstrb   = 4'hf;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!(s_axil_awready && s_axil_wready) && waited < LHM_WAIT_LIMIT);
    @(negedge clk_i);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!s_axil_bvalid && waited < 2 * LHM_WAIT_LIMIT);
    resp  = s_axil_bvalid ? s_axil_bresp : 2'bxx;
    rdata = '0;
    @(negedge clk_i);
    s_axil_bready = 1'b0;
  end else begin
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!s_axil_arready && waited < LHM_WAIT_LIMIT);
    @(negedge clk_i);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!s_axil_rvalid && waited < 2 * LHM_WAIT_LIMIT);
    resp  = s_axil_rvalid ? s_axil_rresp : 2'bxx;
    rdata = s_axil_rdata;
    @(negedge clk_i);
    s_axil_rready = 1'b0;
  end
  if (resp === 2'bxx) begin
    $display("nk_tb_lhm: no answer to the %s of 0x%04h in %0d cycles", write ? "write" : "read",
             addr, waited);
    lhm_errors++;
  end
endtask

task automatic lhm_write(input logic [15:0] addr, input logic [31:0] data);
  logic [31:0] unused;
  logic [ 1:0] resp;
  lhm_access(1, addr, data, unused, resp);
  if (resp !== 2'b00) begin
    $display("nk_tb_lhm: write 0x%04h = 0x%08h answered %0d", addr, data, resp);
    lhm_errors++;
  end
endtask

task automatic lhm_read(input logic [15:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  lhm_access(0, addr, '0, data, resp);
  if (resp !== 2'b00) begin
    $display("nk_tb_lhm: read 0x%04h answered %0d", addr, resp);
    lhm_errors++;
  end
endtask

// The register must hold value in the bits of mask.
task automatic lhm_expect(input logic [15:0] addr, input logic [31:0] mask,
                          input logic [31:0] value, input string what);
  logic [31:0] data;
  lhm_read(addr, data);
  if ((data & mask) !== (value & mask)) begin
    $display("nk_tb_lhm: %s: 0x%04h reads 0x%08h, expected 0x%08h in mask 0x%08h", what, addr,
             data, value, mask);
    lhm_errors++;
  end
endtask

// ---------------------------------------------------------------- irq_o
int unsigned lhm_irq_rises = 0;
logic lhm_irq_q = 1'b0;

always @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    lhm_irq_rises <= 0;
    lhm_irq_q     <= 1'b0;
  end else begin
    lhm_irq_q <= irq;
    if (irq && !lhm_irq_q) lhm_irq_rises <= lhm_irq_rises + 1;
  end
end

// ---------------------------------------------------------------- first cycle after a release
// Every release of rst_ni is followed by a write of TICK in the first cycle
// in which the port may take a transfer, on the write channel, while the
// first-cycle read of nk_tb_top uses the read channel. lhm_setup reads the
// value back.
bit lhm_first_write_done = 0;
bit lhm_reset_seen = 0;

always @(negedge rst_ni) lhm_reset_seen = 1;

always @(posedge rst_ni) begin
  if (lhm_mode != "off" && lhm_reset_seen) begin
    automatic int waited = 0;
    lhm_first_write_done = 0;
    repeat (2) @(posedge clk_i);
    #(CLK_HALF / 4.0);
    s_axil_awaddr  = LR_TICK;
    s_axil_wdata   = LHM_FIRST_TICK;
    s_axil_wstrb   = 4'hf;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!(s_axil_awready && s_axil_wready) && waited < 100);
    @(negedge clk_i);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    while (!s_axil_bvalid && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (!s_axil_bvalid || s_axil_bresp != 2'b00) begin
      $display("nk_tb_lhm: TICK write in the first cycle after reset not answered OKAY");
      lhm_errors++;
    end
    @(negedge clk_i);
    s_axil_bready = 1'b0;
    lhm_first_write_done = 1;
  end
end

// ---------------------------------------------------------------- setup
// Called at the start of every program start, after reset. The checks are
// the state that Section 13.11 of the specification gives after a release.
task automatic lhm_setup();
  logic [31:0] interval;
  logic [31:0] depth;
  logic [31:0] idle;
  logic [31:0] steps;
  logic [31:0] clean;
  if (lhm_mode == "off") return;
  wait (lhm_first_write_done);

  // ---------------------------------------------------------------- state after reset
  lhm_expect(LR_TICK, 32'h0000_ffff, LHM_FIRST_TICK, "first-cycle write");
  lhm_expect(LR_CTRL, 32'hffff_ffff, 32'h0, "CTRL after reset");
  lhm_expect(LR_PAT_COUNT, 32'hffff_ffff, 32'h0, "PAT_COUNT after reset");
  lhm_expect(LR_HIST_CTRL, 32'hffff_ffff, 32'h0, "HIST_CTRL after reset");
  lhm_expect(LR_HIST_STATUS, 32'h0001_71ff, 32'h0, "HIST_STATUS after reset");
  lhm_expect(LR_HIST_WRPTR, 32'hffff_ffff, 32'h0, "HIST_WRPTR after reset");
  for (int t = 0; t < 16; t++)
    lhm_expect(LR_LANE_CFG + 16'(4 * t), 32'hffff_ffff, LHM_MAP_IDENTITY, "LANE_CFG after reset");
  if (lhm_loaded) begin
    for (int w = 0; w < lhm_repo_words; w++) begin
      lhm_expect(LR_REPO + 16'(8 * w), 32'hffff_ffff, lhm_repo[w][31:0],
                 "repository kept over reset");
      lhm_expect(LR_REPO + 16'(8 * w + 4), 32'hffff_ffff, lhm_repo[w][63:32],
                 "repository kept over reset");
    end
  end

  // ---------------------------------------------------------------- repository
  for (int w = 0; w < lhm_repo_words; w++) begin
    lhm_write(LR_REPO + 16'(8 * w), lhm_repo[w][31:0]);
    lhm_write(LR_REPO + 16'(8 * w + 4), lhm_repo[w][63:32]);
  end
  lhm_write(LR_PAT_COUNT, 32'(lhm_pat_count));
  lhm_loaded = 1;

  // ---------------------------------------------------------------- schedule
  // aggressive: every lane due at every tick of one cycle, every pattern at
  // each visit, no idle wait, four fast steps. shortest: the shortest
  // interval with the other settings at their reset values and one fast step.
  if (lhm_mode == "aggressive") begin
    interval = 32'h0000_0000;
    depth    = 32'h0000_0707;
    idle     = 32'd0;
    steps    = 32'h0003_37bf;
    clean    = 32'd1;
  end else begin
    interval = 32'h0000_0000;
    depth    = 32'h0000_0300;
    idle     = 32'd16;
    steps    = 32'h0000_0008;
    clean    = 32'd4;
  end
  lhm_write(LR_TICK, 32'h0);
  lhm_write(LR_INTERVAL, interval);
  lhm_write(LR_DEPTH, depth);
  lhm_write(LR_IDLE, idle);
  lhm_write(LR_STEPS, steps);
  lhm_write(LR_CLEAN, clean);

  // ---------------------------------------------------------------- history ring
  lhm_write(LR_HIST_BASE_LO, LHM_RING_BASE[31:0]);
  lhm_write(LR_HIST_BASE_HI, {24'h0, LHM_RING_BASE[39:32]});
  lhm_write(LR_HIST_SIZE, LHM_RING_SIZE);
  lhm_write(LR_HIST_WRPTR, 32'h0);
  lhm_write(LR_HIST_CTRL, lhm_drain != 0 ? 32'h1 : 32'h0);
  lhm_write(LR_CTRL, 32'h1);
endtask

// ---------------------------------------------------------------- checks at the end
// Section .nk_lhm_expect of the program holds records of four words:
// offset, mask, low and high. The masked register value must lie in
// [low, high].
task automatic lhm_expect_section();
  int pairs = nk_dpi_config_load_section(elf, ".nk_lhm_expect");
  int unsigned offsets[$];
  int unsigned masks[$];
  int unsigned lows[$];
  int unsigned highs[$];
  if (pairs % 2 != 0) begin
    $display("nk_tb_lhm: section .nk_lhm_expect holds %0d words, not records of four", 2 * pairs);
    lhm_errors++;
    return;
  end
  // the section is copied first, because the loader's list is shared
  for (int i = 0; i < pairs; i += 2) begin
    offsets.push_back(nk_dpi_config_offset(i));
    masks.push_back(nk_dpi_config_value(i));
    lows.push_back(nk_dpi_config_offset(i + 1));
    highs.push_back(nk_dpi_config_value(i + 1));
  end
  foreach (offsets[i]) begin
    logic [31:0] data;
    if (offsets[i] == LHM_IRQ_RISES) data = lhm_irq_rises;
    else if (offsets[i] == LHM_IRQ_LEVEL) data = {31'd0, irq};
    else lhm_read(16'(offsets[i]), data);
    if ((data & masks[i]) < lows[i] || (data & masks[i]) > highs[i]) begin
      $display(
          "nk_tb_lhm: register 0x%04h reads 0x%08h, program expects 0x%08h to 0x%08h in mask 0x%08h",
          offsets[i], data, lows[i], highs[i], masks[i]);
      lhm_errors++;
    end
  end
  if (pairs > 0) $display("nk_tb_lhm: %0d register expectations of the program read", pairs / 2);
endtask

// Writes that Section 13.2 refuses: each is answered SLVERR and changes
// nothing.
task automatic lhm_refused_writes();
  logic [31:0] old_value;
  logic [31:0] new_value;
  logic [31:0] unused;
  logic [ 1:0] resp;
  lhm_read(LR_PAT_COUNT, old_value);
  if (old_value[7:0] == 0) begin
    $display("nk_tb_lhm: refused writes need PAT_COUNT above zero");
    lhm_errors++;
  end

  lhm_read(LR_REPO + 16'h04, old_value);
  lhm_access(1, LR_REPO + 16'h04, ~old_value, unused, resp);
  lhm_read(LR_REPO + 16'h04, new_value);
  if (resp !== 2'b10 || new_value !== old_value) begin
    $display("nk_tb_lhm: repository write with PAT_COUNT set answered %0d, word 0x%08h to 0x%08h",
             resp, old_value, new_value);
    lhm_errors++;
  end

  lhm_read(LR_LANE_CFG, old_value);
  lhm_access(1, LR_LANE_CFG, 32'h0000_0208, unused, resp);
  lhm_read(LR_LANE_CFG, new_value);
  if (resp !== 2'b10 || new_value !== old_value) begin
    $display("nk_tb_lhm: LANE_CFG write naming slot 0 twice answered %0d, 0x%08h to 0x%08h", resp,
             old_value, new_value);
    lhm_errors++;
  end

  lhm_access(1, LR_UNLISTED, 32'h1, unused, resp);
  if (resp !== 2'b10) begin
    $display("nk_tb_lhm: write of unlisted offset 0x%04h answered %0d", LR_UNLISTED, resp);
    lhm_errors++;
  end
  lhm_access(0, LR_UNLISTED, '0, new_value, resp);
  if (resp !== 2'b10 || new_value !== 32'h0) begin
    $display("nk_tb_lhm: read of unlisted offset 0x%04h answered %0d with 0x%08h", LR_UNLISTED,
             resp, new_value);
    lhm_errors++;
  end
endtask

// Called after the program's configuration readback; adds the errors
// found here to the run's failures.
task automatic lhm_check(inout int failures);
  logic [31:0] visits;
  logic [31:0] skips;
  logic [31:0] drops;
  logic [31:0] hist;
  lhm_expect_section();
  if (lhm_refusals) lhm_refused_writes();

  if (lhm_mode != "off") begin
    lhm_read(LR_VISITS, visits);
    lhm_read(LR_SKIPS, skips);
    lhm_read(LR_HIST_DROP, drops);
    lhm_read(LR_HIST_STATUS, hist);
    $display("nk_tb_lhm: %0d visits, %0d skipped, %0d passes dropped, history status 0x%08h",
             visits, skips, drops, hist);
    if (visits == 0) begin
      $display("nk_tb_lhm: nk_lhm ran no visit");
      lhm_errors++;
    end
    if (u_clkctl.fast_acks == 0) begin
      $display("nk_tb_lhm: no fast clock step was acknowledged");
      lhm_errors++;
    end

    // no lane of a healthy cluster fails a pattern, so nothing is fenced
    lhm_expect(CR_IRQ_STATUS, LHM_SPARE_IRQS, 32'h0, "fence, spare or exhaustion interrupt");
    for (int t = 0; t < 16; t++)
    lhm_expect(LR_LANE_CFG + 16'(4 * t), 32'hffff_ffff, LHM_MAP_IDENTITY, "LANE_CFG at the end");
  end

  if (lhm_reset_in_visit && (u_clkctl.resets == 0 ||
                             u_clkctl.resets_at_fast_step != u_clkctl.resets)) begin
    $display("nk_tb_lhm: %0d of %0d resets fell inside a visit", u_clkctl.resets_at_fast_step,
             u_clkctl.resets);
    lhm_errors++;
  end
  if (u_clkctl.errors != 0 || u_temp.errors != 0) lhm_errors++;
  if (lhm_errors != 0) begin
    $display("nk_tb_lhm: %0d errors", lhm_errors);
    failures++;
  end
endtask
