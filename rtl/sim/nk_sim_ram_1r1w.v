// ============================================================================
// nk_sim_ram_1r1w.v : behavioural model of a one-read one-write macro
// ============================================================================

module nk_sim_ram_1r1w (
  rclk,
  wclk,
  ren_in,
  raddr_in,
  rdata_out,
  wen_in,
  waddr_in,
  wdata_in,
  wmask_in
);

  parameter DEPTH = 64;
  parameter WIDTH = 64;

  localparam ADDR_W = $clog2(DEPTH);

  input  wire              rclk;
  input  wire              wclk;
  input  wire              ren_in;
  input  wire [ADDR_W-1:0] raddr_in;
  output reg  [WIDTH-1:0]  rdata_out;
  input  wire              wen_in;
  input  wire [ADDR_W-1:0] waddr_in;
  input  wire [WIDTH-1:0]  wdata_in;
  input  wire [WIDTH-1:0]  wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Same-address read and write in one cycle returns the old word.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end

endmodule
