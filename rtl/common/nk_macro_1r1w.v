// ============================================================================
// nk_macro_1r1w.v : ASAP7 one-read one-write macro selection
// ============================================================================

module nk_macro_1r1w (
  clk_i,
  re_i,
  raddr_i,
  rdata_o,
  we_i,
  waddr_i,
  wdata_i
);

  parameter DEPTH = 64;
  parameter WIDTH = 64;

  localparam ADDR_W = $clog2(DEPTH);

  input  wire              clk_i;
  input  wire              re_i;
  input  wire [ADDR_W-1:0] raddr_i;
  output wire [WIDTH-1:0]  rdata_o;
  input  wire              we_i;
  input  wire [ADDR_W-1:0] waddr_i;
  input  wire [WIDTH-1:0]  wdata_i;

  generate
    if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeregfile_128x64 u_ram (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({WIDTH{1'b1}})
      );
    end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      fakeregfile_64x64 u_ram (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({WIDTH{1'b1}})
      );
    end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
      fakeregfile_32x46 u_ram (
        .rclk     (clk_i),
        .wclk     (clk_i),
        .ren_in   (re_i),
        .raddr_in (raddr_i),
        .rdata_out(rdata_o),
        .wen_in   (we_i),
        .waddr_in (waddr_i),
        .wdata_in (wdata_i),
        .wmask_in ({WIDTH{1'b1}})
      );
    end else begin : g_none
      // No macro of this geometry: stop elaboration.
      nk_macro_geometry_not_in_pdk u_missing ();
    end
  endgenerate

endmodule
