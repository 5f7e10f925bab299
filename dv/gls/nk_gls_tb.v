// ============================================================================
// nk_gls_tb.v : gate-level boot run from unknown state
// ============================================================================

`timescale 1ns / 10ps

module nk_gls_tb;

  localparam CLK_HALF = 1.25;
  localparam DRAM_BYTES = 65536;
  localparam BEAT_BYTES = 32;
  localparam RESET_CYCLES = 8;
  localparam RELEASE_EDGES = 2;
  localparam ID_VALUE = 32'h4E4B_0100;
  localparam REG_ID = 16'h0000;
  localparam REG_FETCH_EN = 16'h0010;
  localparam RESP_OKAY = 2'b00;

  // ---------------------------------------------------------------- clocks and reset
  reg         clk;
  reg         rst_n;
  integer     cycle;
  integer     max_cycles;
  integer     released_at;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------- cluster ports
  wire [  5:0] m_axi_awid;
  wire [ 39:0] m_axi_awaddr;
  wire [  7:0] m_axi_awlen;
  wire [  2:0] m_axi_awsize;
  wire [  1:0] m_axi_awburst;
  wire         m_axi_awlock;
  wire [  3:0] m_axi_awcache;
  wire [  2:0] m_axi_awprot;
  wire [  3:0] m_axi_awqos;
  wire         m_axi_awvalid;
  wire         m_axi_awready;
  wire [255:0] m_axi_wdata;
  wire [ 31:0] m_axi_wstrb;
  wire         m_axi_wlast;
  wire         m_axi_wvalid;
  wire         m_axi_wready;
  reg  [  5:0] m_axi_bid;
  wire [  1:0] m_axi_bresp = RESP_OKAY;
  reg          m_axi_bvalid;
  wire         m_axi_bready;
  wire [  5:0] m_axi_arid;
  wire [ 39:0] m_axi_araddr;
  wire [  7:0] m_axi_arlen;
  wire [  2:0] m_axi_arsize;
  wire [  1:0] m_axi_arburst;
  wire         m_axi_arlock;
  wire [  3:0] m_axi_arcache;
  wire [  2:0] m_axi_arprot;
  wire [  3:0] m_axi_arqos;
  wire         m_axi_arvalid;
  wire         m_axi_arready;
  reg  [  5:0] m_axi_rid;
  reg  [255:0] m_axi_rdata;
  wire [  1:0] m_axi_rresp = RESP_OKAY;
  reg          m_axi_rlast;
  reg          m_axi_rvalid;
  wire         m_axi_rready;

  reg  [ 15:0] s_axil_awaddr;
  reg          s_axil_awvalid;
  wire         s_axil_awready;
  reg  [ 31:0] s_axil_wdata;
  reg          s_axil_wvalid;
  wire         s_axil_wready;
  wire [  1:0] s_axil_bresp;
  wire         s_axil_bvalid;
  reg          s_axil_bready;
  reg  [ 15:0] s_axil_araddr;
  reg          s_axil_arvalid;
  wire         s_axil_arready;
  wire [ 31:0] s_axil_rdata;
  wire [  1:0] s_axil_rresp;
  wire         s_axil_rvalid;
  reg          s_axil_rready;

  wire         clk_step_req;
  wire [  3:0] clk_step;
  wire         temp_req;
  wire         irq;

  `NK_GLS_DUT u_dut (
      .clk_i           (clk),
      .clk_test_i      (clk),
      .rst_ni          (rst_n),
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
      .s_axil_wstrb_i  (4'hF),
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
      .clk_step_ack_i  (clk_step_req),
      .temp_req_o      (temp_req),
      .temp_valid_i    (1'b0),
      .temp_code_i     (8'd0),
      .irq_o           (irq)
  );

  // ---------------------------------------------------------------- verdict
  integer errors;

  task fail;
    input [8*80-1:0] reason;
    begin
      $display("gls: FAIL cycle %0d: %0s", cycle, reason);
      errors = errors + 1;
    end
  endtask

  // ---------------------------------------------------------------- control outputs
  // Interface Section 16: low while rst_ni is low and until the release,
  // known (neither X nor Z) from the release on.
  wire [12:0] control = {
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    clk_step_req,
    temp_req,
    irq
  };
  reg in_reset;
  reg checking;

  always @(negedge clk) begin
    if (in_reset && control !== 13'd0) begin
      $display("gls: control outputs in reset %b", control);
      fail("a control output is not low in reset");
    end
    if (checking && ^control === 1'bx) begin
      $display("gls: control outputs %b", control);
      fail("a control output is unknown after the release");
    end
    if (checking && m_axi_arvalid && ^{m_axi_arid, m_axi_araddr, m_axi_arlen} === 1'bx) begin
      fail("read address unknown while valid");
    end
    if (checking && m_axi_awvalid && ^{m_axi_awid, m_axi_awaddr, m_axi_awlen} === 1'bx) begin
      fail("write address unknown while valid");
    end
    if (checking && m_axi_wvalid && ^{m_axi_wstrb, m_axi_wlast} === 1'bx) begin
      fail("write strobes unknown while valid");
    end
    if (checking && s_axil_rvalid && ^{s_axil_rdata, s_axil_rresp} === 1'bx) begin
      fail("configuration read data unknown while valid");
    end
  end

  // ---------------------------------------------------------------- DRAM
  // One read burst and one write burst at a time, answered in order.
  reg     [      7:0] dram                                           [0:DRAM_BYTES-1];
  reg                 rd_busy;
  reg     [     39:0] rd_addr;
  reg     [      7:0] rd_left;
  reg                 wr_busy;
  reg     [     39:0] wr_addr;
  reg     [      5:0] wr_id;
  integer             byte_index;

  assign m_axi_arready = rst_n && !rd_busy;
  assign m_axi_awready = rst_n && !wr_busy && !m_axi_bvalid;
  assign m_axi_wready  = rst_n && wr_busy;

  function [15:0] dram_offset;
    input [39:0] addr;
    begin
      dram_offset = addr[15:0];
    end
  endfunction

  function in_dram;
    input [39:0] addr;
    begin
      in_dram = (^addr !== 1'bx) && addr >= 40'h00_8000_0000 &&
                addr < 40'h00_8000_0000 + DRAM_BYTES;
    end
  endfunction

  task load_beat;
    input [39:0] addr;
    begin
      for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
        m_axi_rdata[byte_index*8+:8] <= dram[dram_offset(addr)+byte_index];
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_busy      <= 1'b0;
      rd_addr      <= 40'd0;
      rd_left      <= 8'd0;
      m_axi_rvalid <= 1'b0;
      m_axi_rlast  <= 1'b0;
      m_axi_rid    <= 6'd0;
      m_axi_rdata  <= 256'd0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        if (!in_dram(m_axi_araddr)) begin
          $display("gls: read address %h", m_axi_araddr);
          fail("read outside the DRAM model");
        end
        rd_busy      <= 1'b1;
        rd_addr      <= m_axi_araddr + BEAT_BYTES;
        rd_left      <= m_axi_arlen;
        m_axi_rid    <= m_axi_arid;
        m_axi_rvalid <= 1'b1;
        m_axi_rlast  <= (m_axi_arlen == 8'd0);
        load_beat(m_axi_araddr);
      end else if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) begin
          rd_busy      <= 1'b0;
          m_axi_rvalid <= 1'b0;
          m_axi_rlast  <= 1'b0;
        end else begin
          rd_addr     <= rd_addr + BEAT_BYTES;
          rd_left     <= rd_left - 8'd1;
          m_axi_rlast <= (rd_left == 8'd1);
          load_beat(rd_addr);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy      <= 1'b0;
      wr_addr      <= 40'd0;
      wr_id        <= 6'd0;
      m_axi_bvalid <= 1'b0;
      m_axi_bid    <= 6'd0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        if (!in_dram(m_axi_awaddr)) begin
          $display("gls: write address %h", m_axi_awaddr);
          fail("write outside the DRAM model");
        end
        wr_busy <= 1'b1;
        wr_addr <= m_axi_awaddr;
        wr_id   <= m_axi_awid;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
          if (m_axi_wstrb[byte_index]) begin
            dram[dram_offset(wr_addr)+byte_index] <= m_axi_wdata[byte_index*8+:8];
          end
        end
        wr_addr <= wr_addr + BEAT_BYTES;
        if (m_axi_wlast) begin
          wr_busy      <= 1'b0;
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= wr_id;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- trace
  reg trace;

  always @(posedge clk) begin
    if (trace && rst_n === 1'b1) begin
      if (m_axi_arvalid && m_axi_arready) begin
        $display("gls: cycle %0d read %h id %0d len %0d", cycle, m_axi_araddr, m_axi_arid, m_axi_arlen);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        $display("gls: cycle %0d write %h id %0d len %0d", cycle, m_axi_awaddr, m_axi_awid, m_axi_awlen);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        $display("gls: cycle %0d write data %h strobes %h", cycle, m_axi_wdata, m_axi_wstrb);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        $display("gls: cycle %0d read data id %0d last %b %h", cycle, m_axi_rid, m_axi_rlast, m_axi_rdata);
      end
    end
  end

  function [63:0] dram_dword;
    input [39:0] addr;
    integer index;
    begin
      for (index = 0; index < 8; index = index + 1) begin
        dram_dword[index*8+:8] = dram[dram_offset(addr)+index];
      end
    end
  endfunction

  // ---------------------------------------------------------------- configuration port
  task config_write;
    input [15:0] addr;
    input [31:0] data;
    begin
      @(negedge clk);
      s_axil_awaddr  = addr;
      s_axil_wdata   = data;
      s_axil_awvalid = 1'b1;
      s_axil_wvalid  = 1'b1;
      @(posedge clk);
      while (!(s_axil_awready && s_axil_wready)) @(posedge clk);
      @(negedge clk);
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      s_axil_bready  = 1'b1;
      @(posedge clk);
      while (!s_axil_bvalid) @(posedge clk);
      if (s_axil_bresp !== RESP_OKAY) begin
        fail("configuration write not answered OKAY");
      end
      @(negedge clk);
      s_axil_bready = 1'b0;
    end
  endtask

  task config_read;
    input [15:0] addr;
    output [31:0] data;
    begin
      s_axil_araddr  = addr;
      s_axil_arvalid = 1'b1;
      @(posedge clk);
      while (!s_axil_arready) @(posedge clk);
      @(negedge clk);
      s_axil_arvalid = 1'b0;
      s_axil_rready  = 1'b1;
      @(posedge clk);
      while (!s_axil_rvalid) @(posedge clk);
      data = s_axil_rdata;
      if (s_axil_rresp !== RESP_OKAY) begin
        fail("configuration read not answered OKAY");
      end
      @(negedge clk);
      s_axil_rready = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------- expected results
  // The program's arithmetic, done again here: the sum of the first
  // GLS_TERMS squares, then an amoadd of GLS_ADDEND to it in tile memory.
  reg [63:0] expect_sum;
  integer    term;

  initial begin
    expect_sum = 64'd0;
    for (term = 1; term <= `GLS_TERMS; term = term + 1) begin
      expect_sum = expect_sum + term * term;
    end
  end

  // ---------------------------------------------------------------- run
  reg [  1023:0] hex_path;
  reg [    39:0] tohost_addr;
  reg [    39:0] result_addr;
  reg [    31:0] id_read;
  reg [    63:0] tohost;

  initial begin
    errors         = 0;
    cycle          = 0;
    in_reset       = 1'b0;
    checking       = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b0;
    s_axil_awaddr  = 16'd0;
    s_axil_wdata   = 32'd0;
    s_axil_araddr  = 16'd0;

    if (!$value$plusargs("hex=%s", hex_path) || !$value$plusargs("tohost=%h", tohost_addr) ||
        !$value$plusargs("result=%h", result_addr)) begin
      $display("gls: FAIL missing +hex, +tohost or +result");
      $finish;
    end
    trace = $test$plusargs("trace");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 20000;
    end
    for (byte_index = 0; byte_index < DRAM_BYTES; byte_index = byte_index + 1) begin
      dram[byte_index] = 8'd0;
    end
    $readmemh(hex_path, dram);

    // Every flip-flop starts unknown. rst_ni falls after the first edges.
    rst_n = 1'bx;
    repeat (2) @(posedge clk);
    #0.3 rst_n = 1'b0;
    #0.2 in_reset = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);

    // Release between edges; the cluster leaves reset on the second edge.
    @(negedge clk);
    rst_n = 1'b1;
    repeat (RELEASE_EDGES) @(posedge clk);
    released_at = cycle;
    #0.1 in_reset = 1'b0;
    checking = 1'b1;

    // First cycle after the release
    config_read(REG_ID, id_read);
    if (id_read !== ID_VALUE) begin
      $display("gls: ID read %h", id_read);
      fail("ID register differs from the specification");
    end
    config_write(REG_FETCH_EN, 32'd1);

    tohost = 64'd0;
    while (tohost == 64'd0 && cycle < max_cycles) begin
      @(posedge clk);
      tohost = dram_dword(tohost_addr);
    end

    if (tohost == 64'd0) begin
      fail("watchdog: no program end");
    end else if (tohost !== 64'd1) begin
      $display("gls: tohost %h", tohost);
      fail("program ended with an error code");
    end
    if (dram_dword(result_addr) !== expect_sum) begin
      $display("gls: sum %0d, expected %0d", dram_dword(result_addr), expect_sum);
      fail("sum of squares differs");
    end
    if (dram_dword(result_addr + 8) !== expect_sum) begin
      $display("gls: amoadd old value %0d, expected %0d", dram_dword(result_addr + 8), expect_sum);
      fail("amoadd old value differs");
    end
    if (dram_dword(result_addr + 16) !== expect_sum + `GLS_ADDEND) begin
      $display("gls: tile memory %0d, expected %0d", dram_dword(result_addr + 16),
               expect_sum + `GLS_ADDEND);
      fail("tile memory word differs");
    end

    if (errors == 0) begin
      $display("gls: PASS %0d cycles after the release, program end at cycle %0d",
               cycle - released_at, cycle);
    end else begin
      $display("gls: FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
