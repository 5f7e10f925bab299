// ============================================================================
// nk_macro_sp.v : ASAP7 single-port macro selection
// ============================================================================

module nk_macro_sp (
  clk_i,
  ce_i,
  we_i,
  addr_i,
  wdata_i,
  rdata_o
);

  parameter DEPTH = 256;
  parameter WIDTH = 64;

  localparam ADDR_W = $clog2(DEPTH);

  input  wire              clk_i;
  input  wire              ce_i;
  input  wire              we_i;
  input  wire [ADDR_W-1:0] addr_i;
  input  wire [WIDTH-1:0]  wdata_i;
  output wire [WIDTH-1:0]  rdata_o;

  generate
    if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (DEPTH == 256 && WIDTH == 128) begin : g_256x128
      fakeram_256x128 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (DEPTH == 256 && WIDTH == 64) begin : g_256x64
      fakeram_256x64 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_ram (
        .clk    (clk_i),
        .ce_in  (ce_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
      );
    end else begin : g_none
      // No macro of this geometry: stop elaboration.
      nk_macro_geometry_not_in_pdk u_missing ();
    end
  endgenerate

endmodule
