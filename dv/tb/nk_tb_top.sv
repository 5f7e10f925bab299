// ============================================================================
// nk_tb_top.sv : top-level testbench of nk_cluster
// ============================================================================
module nk_tb_top;
  import nk_tb_pkg::*;

  localparam real CLK_HALF = 1.25;
  localparam logic [15:0] CR_ID = 16'h0000;
  localparam logic [15:0] CR_STATUS = 16'h0004;
  localparam logic [15:0] CR_FETCH_EN = 16'h0010;
  localparam logic [15:0] CR_BOOT_ADDR = 16'h0100;
  localparam logic [15:0] CR_COMMIT = 16'h1008;
  localparam logic [31:0] ID_VALUE = 32'h4e4b_0100;
  localparam int RESET_CYCLES = 6;
  localparam int DRAIN_CYCLES = 3000;
  localparam int RESET_WAIT = 20000;
  localparam int QUIET_CYCLES = 200;
  localparam int MISMATCH_LIMIT = 200;

  // ---------------------------------------------------------------- clocks and reset
  logic clk_i = 1'b0;
  logic clk_test_i = 1'b0;
  logic rst_ni = 1'b1;
  real  test_half = CLK_HALF;

  always #(CLK_HALF) clk_i = ~clk_i;
  always #(test_half) clk_test_i = ~clk_test_i;

  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  // ---------------------------------------------------------------- power-up
  // A simulator clears a flip-flop with an asynchronous reset only on a falling
  // edge of its reset net, while hardware clears it for as long as the net is
  // low. The cluster's synchronized reset is therefore held high from time 0
  // until just before rst_ni first falls, so that the fall is an edge on it
  // whatever value the synchronizer powers up with.
  initial begin
    force u_dut.u_rst_sync.rst_no = 1'b1;
    #(CLK_HALF / 4.0);
    release u_dut.u_rst_sync.rst_no;
  end

  // ---------------------------------------------------------------- cluster ports
  logic [  5:0] m_axi_awid;
  logic [ 39:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awlock;
  logic [  3:0] m_axi_awcache;
  logic [  2:0] m_axi_awprot;
  logic [  3:0] m_axi_awqos;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [ 31:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  5:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  5:0] m_axi_arid;
  logic [ 39:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arlock;
  logic [  3:0] m_axi_arcache;
  logic [  2:0] m_axi_arprot;
  logic [  3:0] m_axi_arqos;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  5:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic [ 15:0] s_axil_awaddr = '0;
  logic         s_axil_awvalid = 1'b0;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata = '0;
  logic [  3:0] s_axil_wstrb = '0;
  logic         s_axil_wvalid = 1'b0;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready = 1'b0;
  logic [ 15:0] s_axil_araddr = '0;
  logic         s_axil_arvalid = 1'b0;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready = 1'b0;

  logic         clk_step_req;
  logic [  3:0] clk_step;
  logic         clk_step_ack = 1'b0;
  logic         temp_req;
  logic         temp_valid = 1'b0;
  logic [  7:0] temp_code = '0;
  logic         irq;

  // ---------------------------------------------------------------- design
  nk_cluster u_dut (
      .clk_i           (clk_i),
      .clk_test_i      (clk_test_i),
      .rst_ni          (rst_ni),
      .m_axi_awid_o    (m_axi_awid),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awlock_o  (m_axi_awlock),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_awqos_o   (m_axi_awqos),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_bid_i     (m_axi_bid),
      .m_axi_bresp_i   (m_axi_bresp),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_arid_o    (m_axi_arid),
      .m_axi_araddr_o  (m_axi_araddr),
      .m_axi_arlen_o   (m_axi_arlen),
      .m_axi_arsize_o  (m_axi_arsize),
      .m_axi_arburst_o (m_axi_arburst),
      .m_axi_arlock_o  (m_axi_arlock),
      .m_axi_arcache_o (m_axi_arcache),
      .m_axi_arprot_o  (m_axi_arprot),
      .m_axi_arqos_o   (m_axi_arqos),
      .m_axi_arvalid_o (m_axi_arvalid),
      .m_axi_arready_i (m_axi_arready),
      .m_axi_rid_i     (m_axi_rid),
      .m_axi_rdata_i   (m_axi_rdata),
      .m_axi_rresp_i   (m_axi_rresp),
      .m_axi_rlast_i   (m_axi_rlast),
      .m_axi_rvalid_i  (m_axi_rvalid),
      .m_axi_rready_o  (m_axi_rready),
      .s_axil_awaddr_i (s_axil_awaddr),
      .s_axil_awprot_i (3'b000),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i  (s_axil_wdata),
      .s_axil_wstrb_i  (s_axil_wstrb),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready),
      .s_axil_araddr_i (s_axil_araddr),
      .s_axil_arprot_i (3'b000),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready),
      .clk_step_req_o  (clk_step_req),
      .clk_step_o      (clk_step),
      .clk_step_ack_i  (clk_step_ack),
      .temp_req_o      (temp_req),
      .temp_valid_i    (temp_valid),
      .temp_code_i     (temp_code),
      .irq_o           (irq)
  );

  // ---------------------------------------------------------------- DRAM
  nk_tb_axi_dram u_dram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awvalid_i(m_axi_awvalid),
      .awready_o(m_axi_awready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .wvalid_i (m_axi_wvalid),
      .wready_o (m_axi_wready),
      .bid_o    (m_axi_bid),
      .bresp_o  (m_axi_bresp),
      .bvalid_o (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arburst_i(m_axi_arburst),
      .arvalid_i(m_axi_arvalid),
      .arready_o(m_axi_arready),
      .rid_o    (m_axi_rid),
      .rdata_o  (m_axi_rdata),
      .rresp_o  (m_axi_rresp),
      .rlast_o  (m_axi_rlast),
      .rvalid_o (m_axi_rvalid),
      .rready_i (m_axi_rready)
  );

  // ---------------------------------------------------------------- port protocol checks
  nk_tb_port_chk u_port_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .awvalid_i   (m_axi_awvalid),
      .awready_i   (m_axi_awready),
      .aw_payload_i({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}),
      .wvalid_i    (m_axi_wvalid),
      .wready_i    (m_axi_wready),
      .w_payload_i ({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
      .arvalid_i   (m_axi_arvalid),
      .arready_i   (m_axi_arready),
      .ar_payload_i({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}),
      .bvalid_i    (s_axil_bvalid),
      .bready_i    (s_axil_bready),
      .rvalid_i    (s_axil_rvalid),
      .rready_i    (s_axil_rready),
      .r_payload_i ({s_axil_rdata, s_axil_rresp}),
      .step_req_i  (clk_step_req),
      .step_ack_i  (clk_step_ack),
      .step_i      (clk_step),
      .axil_ready_i({s_axil_awready, s_axil_wready, s_axil_arready}),
      .out_valid_i ({m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, clk_step_req, temp_req, irq})
  );

  // ---------------------------------------------------------------- clock controller, sensor, nk_lhm
  real clkctl_half;

  nk_tb_clkctl u_clkctl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .step_req_i (clk_step_req),
      .step_i     (clk_step),
      .step_ack_o (clk_step_ack),
      .test_half_o(clkctl_half)
  );

  always @(clkctl_half) test_half = clkctl_half;

  nk_tb_temp u_temp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (temp_req),
      .valid_o(temp_valid),
      .code_o (temp_code)
  );

`include "nk_tb_lhm.svh"

  // ---------------------------------------------------------------- model events and time
  int model_errors = 0;
  logic commit_pulse_q;

  always @(negedge clk_i) begin
    if (rst_ni) begin
      nk_dpi_tick();
      model_errors += nk_dpi_flush(longint'(cycle));
      if (commit_pulse_q) nk_dpi_commit_copied();
    end
  end

  // ---------------------------------------------------------------- partition commit
  // The model takes a committed table when nk_part copies it, which is later
  // than the COMMIT write once traffic has to drain. The involved tiles are
  // held from the copy until the icache_inv pulse five cycles later, so the
  // pulse marks the copy as far as any hart can tell. The table is applied
  // after the flush of the pulse's cycle, because the instruction at WB in
  // that cycle retires under the old table without being fetched again.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) commit_pulse_q <= 1'b0;
    else commit_pulse_q <= u_dut.u_part.icache_inv_o != '0;
  end

  // ---------------------------------------------------------------- corner-case coverage
  // A fence counts when its map request with copy reaches a tile whose hart
  // retired a vector instruction in the FENCE_NEAR cycles before it, and
  // that hart retires another vector instruction after the acknowledge.
  localparam longint FENCE_NEAR = 100;

  longint unsigned commits_under_traffic = 0;
  longint unsigned fences_in_kernel = 0;
  logic [15:0] map_req_q;
  bit fence_near[16];
  bit fence_watch[16];
  longint fence_mark[16];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_req_q <= '0;
      for (int t = 0; t < 16; t++) begin
        fence_near[t]  = 0;
        fence_watch[t] = 0;
      end
    end else begin
      automatic logic [15:0] request = u_dut.u_lhm.map_req_o;
      map_req_q <= request;
      for (int t = 0; t < 16; t++) begin
        automatic longint retired_vector = nk_dpi_cover_vector_retired(t);
        if (request[t] && !map_req_q[t] && u_dut.u_lhm.map_copy_o) begin
          fence_near[t]  = retired_vector != 0 &&
                           longint'(cycle) - nk_dpi_cover_vector_cycle(t) <= FENCE_NEAR;
          fence_watch[t] = 0;
        end
        if (!request[t] && map_req_q[t]) begin
          fence_watch[t] = fence_near[t];
          fence_mark[t]  = retired_vector;
          fence_near[t]  = 0;
        end
        if (fence_watch[t] && retired_vector > fence_mark[t]) begin
          fences_in_kernel++;
          fence_watch[t] = 0;
        end
      end
    end
  end

  // One line per corner case, summed over runs by dv/tb/cover_report.py.
  task automatic cover_print();
    $display("cover: lrsc_two_partitions %0d", nk_dpi_cover_lrsc_races());
    $display("cover: indexed_store_vstart_resume %0d", nk_dpi_cover_indexed_resumes());
    $display("cover: lane_fence_chained_kernel %0d", fences_in_kernel);
    $display("cover: commit_under_traffic %0d", commits_under_traffic);
    $display("cover: axi_ids_exhausted_out_of_order %0d", u_dram.exhausted_out_of_order);
  endtask

  // ---------------------------------------------------------------- AXI4-Lite master
  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data);
    int waited = 0;
    @(negedge clk_i);
    s_axil_awaddr  = addr;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hf;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!(s_axil_awready && s_axil_wready) && waited < 1000);
    @(negedge clk_i);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!s_axil_bvalid && waited < 2000);
    if (waited >= 2000 || s_axil_bresp != 2'b00) begin
      $display("nk_tb_top: configuration write 0x%04h = 0x%08h resp %0d after %0d cycles", addr,
               data, s_axil_bresp, waited);
      monitor_errors++;
    end
    @(negedge clk_i);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data);
    int waited = 0;
    @(negedge clk_i);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!s_axil_arready && waited < 1000);
    @(negedge clk_i);
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!s_axil_rvalid && waited < 2000);
    data = s_axil_rdata;
    if (waited >= 2000 || s_axil_rresp != 2'b00) begin
      $display("nk_tb_top: configuration read 0x%04h resp %0d after %0d cycles", addr,
               s_axil_rresp, waited);
      monitor_errors++;
    end
    @(negedge clk_i);
    s_axil_rready = 1'b0;
  endtask

  // One write through the port, mirrored into the model.
  task automatic configure_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] status;
    int polls = 0;
    longint events = nk_dpi_memory_events();
    bit traffic = u_dram.outstanding() != 0;
    axil_write(addr, data);
    nk_dpi_cfg_write(int'(addr), int'(data));
    if (addr == CR_COMMIT) begin
      do begin
        axil_read(CR_STATUS, status);
        polls++;
        if (u_dram.outstanding() != 0) traffic = 1;
      end while (status[0] && polls < 20000);
      if (traffic || nk_dpi_memory_events() != events) commits_under_traffic++;
      if (status[0]) begin
        $display("nk_tb_top: partition commit still busy after %0d polls", polls);
        monitor_errors++;
      end
      // a commit that involves no tile gives no icache_inv pulse
      nk_dpi_commit_copied();
    end
  endtask

  // ---------------------------------------------------------------- program start
  string elf;

  task automatic start_program();
    longint entry = nk_dpi_entry();
    int pairs = nk_dpi_config_load(elf);
    bit fetch_written = 0;
    lhm_setup();
    for (int h = 0; h < 16; h++) begin
      configure_write(CR_BOOT_ADDR + 16'(8 * h), entry[31:0]);
      configure_write(CR_BOOT_ADDR + 16'(8 * h + 4), {24'h0, entry[39:32]});
    end
    for (int i = 0; i < pairs; i++) begin
      logic [15:0] offset = 16'(nk_dpi_config_offset(i));
      if (offset == CR_FETCH_EN) fetch_written = 1;
      configure_write(offset, nk_dpi_config_value(i));
    end
    if (!fetch_written) configure_write(CR_FETCH_EN, 32'h1);
  endtask

  // Writes of .nk_config_run while the harts run; an offset of 0xffff is a
  // pause of value cycles.
  task automatic run_configuration();
    int pairs = nk_dpi_config_load_section(elf, ".nk_config_run");
    for (int i = 0; i < pairs; i++) begin
      logic [15:0] offset = 16'(nk_dpi_config_offset(i));
      int value = nk_dpi_config_value(i);
      if (offset == 16'hffff) repeat (value) @(posedge clk_i);
      else configure_write(offset, value);
    end
  endtask

  // ---------------------------------------------------------------- reset
  // rst_ni falls between clock edges, as an asynchronous reset may.
  task automatic apply_reset();
    if (rst_ni) begin
      #(CLK_HALF / 3.0);
      rst_ni = 1'b0;
    end
    repeat (RESET_CYCLES) @(posedge clk_i);
    #(CLK_HALF / 2.0);
    rst_ni = 1'b1;
  endtask

  // Reads the ID register in the first cycle after the synchronized release.
  task automatic first_cycle_access();
    int waited = 0;
    repeat (2) @(posedge clk_i);
    #(CLK_HALF / 4.0);
    s_axil_araddr  = CR_ID;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    do begin
      @(posedge clk_i);
      waited++;
    end while (!s_axil_arready && waited < 100);
    @(negedge clk_i);
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    if (!s_axil_rvalid || s_axil_rdata != ID_VALUE) begin
      $display("nk_tb_top: ID read right after reset gave 0x%08h after %0d cycles", s_axil_rdata,
               waited);
      monitor_errors++;
    end
    @(negedge clk_i);
    s_axil_rready = 1'b0;
  endtask

  // ---------------------------------------------------------------- drain after the program end
  // Waits until no memory event has been seen for QUIET_CYCLES and the DRAM
  // slave holds no burst, or DRAIN_CYCLES at most. Harts that spin or sleep
  // after the end produce no memory events.
  task automatic drain();
    longint events = nk_dpi_memory_events();
    int quiet = 0;
    for (int i = 0; i < DRAIN_CYCLES && quiet < QUIET_CYCLES; i++) begin
      @(posedge clk_i);
      if (nk_dpi_memory_events() != events || u_dram.outstanding() != 0) begin
        events = nk_dpi_memory_events();
        quiet  = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  // ---------------------------------------------------------------- configuration readback
  // Pairs of .nk_expect_cfg: registers whose value the program states.
  task automatic expect_configuration(output int differences);
    int pairs = nk_dpi_config_load_section(elf, ".nk_expect_cfg");
    differences = 0;
    for (int i = 0; i < pairs; i++) begin
      logic [15:0] offset = 16'(nk_dpi_config_offset(i));
      logic [31:0] expected = nk_dpi_config_value(i);
      logic [31:0] value;
      axil_read(offset, value);
      if (value !== expected) begin
        $display("nk_tb_top: configuration register 0x%04h reads 0x%08h, program expects 0x%08h",
                 offset, value, expected);
        differences++;
      end
    end
  endtask

  // ---------------------------------------------------------------- tile memory comparison
  // The backdoor bound into every nk_smem dumps its banks at the next edge.
  task automatic smem_compare(output int differences);
    nk_dpi_smem_dump_request();
    repeat (2) @(posedge clk_i);
    differences = nk_dpi_smem_compare();
  endtask

  // ---------------------------------------------------------------- run
  initial begin : run
    automatic string seed_name = "default";
    automatic int unsigned seed = 0;
    automatic longint unsigned max_cycles = 3000000;
    automatic longint unsigned reset_at = 0;
    automatic int reset_axi = 0;
    automatic int cfg_diffs = 0;
    automatic int trace = 0;
    automatic int failures = 0;
    automatic int dram_diffs = 0;
    automatic int smem_diffs = 0;
    automatic int expect_outstanding = 0;
    automatic longint tohost = 0;

    if (!$value$plusargs("elf=%s", elf)) begin
      $display("nk_tb_top: +elf=PROGRAM is required");
      $fatal(1);
    end
    void'($value$plusargs("seed_name=%s", seed_name));
    for (int i = 0; i < seed_name.len(); i++) seed = (seed ^ {24'h0, seed_name[i]}) * 32'h0100_0193;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_axi=%d", reset_axi));
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    $display("nk_tb_top: program %s, seed %s (0x%08h)", elf, seed_name, seed);

    if (nk_dpi_init(elf, 1, trace) != 0) $fatal(1, "nk_tb_top: cannot load %s", elf);

    apply_reset();
    first_cycle_access();
    start_program();
    if (reset_at == 0) begin
      fork
        run_configuration();
      join_none
    end

    // Reset in mid-traffic, then the whole program again. With +reset_axi=N
    // the reset waits from reset_at until N bursts are outstanding at the
    // DRAM slave.
    if (reset_at != 0) begin
      automatic int waited = 0;
      while (cycle < reset_at && !(nk_dpi_tohost_seen() != 0)) @(posedge clk_i);
      while (reset_axi != 0 && u_dram.outstanding() < reset_axi && waited < RESET_WAIT &&
             !(nk_dpi_tohost_seen() != 0)) begin
        @(posedge clk_i);
        waited++;
      end
      if (nk_dpi_tohost_seen() != 0) begin
        $display("nk_tb_top: program ended at cycle %0d, before the reset point", cycle);
        failures++;
      end else if (u_dram.outstanding() < reset_axi) begin
        $display("nk_tb_top: fewer than %0d AXI bursts outstanding in %0d cycles from cycle %0d",
                 reset_axi, RESET_WAIT, reset_at);
        failures++;
      end
      $display("nk_tb_top: reset at cycle %0d with %0d AXI bursts outstanding", cycle,
               u_dram.outstanding());
      apply_reset();
      // the DRAM slave is reset with the cluster and abandons its bursts
      if (u_dram.outstanding() != 0 || m_axi_bvalid || m_axi_rvalid) begin
        $display("nk_tb_top: DRAM slave still holds %0d bursts after reset",
                 u_dram.outstanding());
        failures++;
      end
      nk_dpi_reset(elf);
      first_cycle_access();
      start_program();
    end

    // A run that has diverged from the model stops early.
    while (!(nk_dpi_tohost_seen() != 0) && cycle < max_cycles &&
           nk_dpi_mismatches() < MISMATCH_LIMIT)
      @(posedge clk_i);
    if (nk_dpi_mismatches() >= MISMATCH_LIMIT) begin
      $display("nk_tb_top: stopped after %0d model mismatches at cycle %0d", nk_dpi_mismatches(),
               cycle);
      failures++;
    end else if (!(nk_dpi_tohost_seen() != 0)) begin
      $display("nk_tb_top: watchdog, no program end after %0d cycles", cycle);
      failures++;
    end
    drain();

    // ---------------------------------------------------------------- results
    tohost = nk_dpi_tohost_value();
    if ((nk_dpi_tohost_seen() != 0) && tohost != 1) begin
      $display("nk_tb_top: program reported failure code %0d", tohost >>> 1);
      failures++;
    end
    dram_diffs = nk_dpi_dram_compare();
    smem_compare(smem_diffs);
    expect_configuration(cfg_diffs);
    if (cfg_diffs != 0) failures++;
    lhm_check(failures);
    $display("nk_tb_top: at most %0d AXI bursts were outstanding", u_dram.max_outstanding);
    if ($value$plusargs("axi_expect_outstanding=%d", expect_outstanding) &&
        u_dram.max_outstanding < expect_outstanding) begin
      $display("nk_tb_top: %0d AXI bursts were expected outstanding at once", expect_outstanding);
      failures++;
    end
    if (nk_dpi_unperformed() != 0) begin
      $display("nk_tb_top: %0d tile memory accesses never reported by a bank",
               nk_dpi_unperformed());
      failures++;
    end
    if (u_dram.protocol_errors != 0) begin
      $display("nk_tb_top: %0d AXI protocol errors at the DRAM slave", u_dram.protocol_errors);
      failures++;
    end
    if (nk_dpi_mismatches() != 0 || monitor_errors != 0 || dram_diffs != 0 || smem_diffs != 0)
      failures++;
    for (int h = 0; h < 16; h++) begin
      if (nk_dpi_retired(h) != 0) $display("nk_tb_top: hart %0d retired %0d", h, nk_dpi_retired(h));
    end
    $display(
        "nk_tb_top: %0d model mismatches, %0d monitor errors, %0d DRAM and %0d tile memory differences, %0d cycles",
        nk_dpi_mismatches(), monitor_errors, dram_diffs, smem_diffs, cycle);
    cover_print();
    if (failures != 0) $fatal(1, "nk_tb_top: FAIL %s", elf);
    $display("nk_tb_top: PASS %s", elf);
    $finish;
  end

endmodule
