// ============================================================================
// nk_axi_rdbuf.v : read data reassembly buffer and its read arbiter
// ============================================================================

module nk_axi_rdbuf (
    clk_i,
    rst_ni,
    wr_valid_i,
    wr_addr_i,
    wr_data_i,
    rd_req_i,
    rd_addr_i,
    rd_gnt_o,
    rd_data_o
);

  localparam PORTS = 4;
  localparam ADDR_W = 7;
  localparam DEPTH = 128;
  localparam DATA_W = 256;

  input wire clk_i;
  input wire rst_ni;
  input wire wr_valid_i;
  input wire [ADDR_W-1:0] wr_addr_i;
  input wire [DATA_W-1:0] wr_data_i;
  input wire [PORTS-1:0] rd_req_i;
  input wire [PORTS*ADDR_W-1:0] rd_addr_i;
  output reg [PORTS-1:0] rd_gnt_o;
  output wire [DATA_W-1:0] rd_data_o;

  reg  [1:0] prio_q;
  reg  [1:0] winner;
  reg        found;
  reg  [1:0] cand;
  wire       rd_valid;

  // ---------------------------------------------------------------- round robin
  always @(*) begin : read_arb
    integer k;
    winner = 2'd0;
    found  = 1'b0;
    for (k = 0; k < PORTS; k = k + 1) begin
      cand = prio_q + k[1:0];
      if (!found && rd_req_i[cand]) begin
        winner = cand;
        found  = 1'b1;
      end
    end
    rd_gnt_o = {PORTS{1'b0}};
    rd_gnt_o[winner] = found;
  end

  assign rd_valid = |rd_req_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= 2'd0;
    end else if (rd_valid) begin
      prio_q <= winner + 2'd1;
    end
  end

  // ---------------------------------------------------------------- buffer
  nk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (rd_valid),
      .raddr_i(rd_addr_i[winner*ADDR_W+:ADDR_W]),
      .rdata_o(rd_data_o),
      .we_i   (wr_valid_i),
      .waddr_i(wr_addr_i),
      .wdata_i(wr_data_i)
  );

endmodule
