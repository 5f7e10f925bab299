// ============================================================================
// nk_sim_ram_sp.v : behavioural model of a single-port macro
// ============================================================================

module nk_sim_ram_sp (
  clk,
  ce_in,
  we_in,
  addr_in,
  wd_in,
  rd_out
);

  parameter DEPTH = 256;
  parameter WIDTH = 64;

  localparam ADDR_W = $clog2(DEPTH);

  input  wire              clk;
  input  wire              ce_in;
  input  wire              we_in;
  input  wire [ADDR_W-1:0] addr_in;
  input  wire [WIDTH-1:0]  wd_in;
  output reg  [WIDTH-1:0]  rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Read data is valid only after a read: a write or an idle cycle leaves it
  // unknown, so a design that relies on held data fails in simulation.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= {WIDTH{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
