// ============================================================================
// nk_ram_sp.v : single-port RAM wrapper, flops or macro
// ============================================================================

module nk_ram_sp (
    clk_i,
    en_i,
    we_i,
    addr_i,
    wdata_i,
    rdata_o
);

  parameter DEPTH = 64;
  parameter WIDTH = 64;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_BITS = 4096;

  // ---------------------------------------------------------------- macro choice
  // Macro depth and width from the ASAP7 fakeram set, by the depth of the array.
  localparam MACRO_DEPTH = (DEPTH % 2048 == 0) ? 2048 :
                           (DEPTH % 256 == 0)  ? 256  :
                           (DEPTH % 128 == 0)  ? 128  :
                           (DEPTH % 64 == 0)   ? 64   : 0;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 2048) ? 39 :
                           (MACRO_DEPTH == 256 && WIDTH % 256 == 0) ? 256 :
                           (MACRO_DEPTH == 256 && WIDTH > 64) ? 128 :
                           (MACRO_DEPTH == 256) ? 64 :
                           (MACRO_DEPTH == 128) ? 64 : 256;
  localparam MACRO_ROWS = (MACRO_DEPTH == 0) ? 1 : DEPTH / MACRO_DEPTH;
  localparam MACRO_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam MACRO_AW = (MACRO_DEPTH > 1) ? $clog2(MACRO_DEPTH) : 1;
  localparam ROW_W = (MACRO_ROWS > 1) ? $clog2(MACRO_ROWS) : 1;

  input wire clk_i;
  input wire en_i;
  input wire we_i;
  input wire [ADDR_W-1:0] addr_i;
  input wire [WIDTH-1:0] wdata_i;
  output wire [WIDTH-1:0] rdata_o;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flop

      // ---------------------------------------------------------------- flop array
      // Every row and the read register load through a clock gate of their
      // own, so no stored bit needs a load multiplexer.
      wire    [DEPTH*WIDTH-1:0] words;
      wire    [      DEPTH-1:0] read_row;
      wire                      clk_read;
      reg     [      WIDTH-1:0] read_word;
      reg     [      WIDTH-1:0] rdata_q;
      integer                   pick;

      genvar row;
      for (row = 0; row < DEPTH; row = row + 1) begin : g_row
        localparam [ADDR_W-1:0] ROW_ADDR = row;
        wire             clk_row;
        reg  [WIDTH-1:0] word_q;

        nk_clk_gate u_gate (
            .clk_i(clk_i),
            .en_i (en_i && we_i && (addr_i == ROW_ADDR)),
            .clk_o(clk_row)
        );

        always @(posedge clk_row) begin
          word_q <= wdata_i;
        end

        assign words[row*WIDTH+:WIDTH] = word_q;
        assign read_row[row]           = (addr_i == ROW_ADDR);
      end

      // ---------------------------------------------------------------- read select
      // The read address is decoded into one select per row, so each read
      // bit is one AND-OR over the rows rather than a multiplexer tree
      // steered by the address bits.
      always @* begin
        read_word = {WIDTH{1'b0}};
        for (pick = 0; pick < DEPTH; pick = pick + 1) begin
          read_word = read_word | (words[pick*WIDTH+:WIDTH] & {WIDTH{read_row[pick]}});
        end
      end

      nk_clk_gate u_read_gate (
          .clk_i(clk_i),
          .en_i (en_i && !we_i),
          .clk_o(clk_read)
      );

      always @(posedge clk_read) begin
        rdata_q <= read_word;
      end

      assign rdata_o = rdata_q;

    end else begin : g_macro

      // ---------------------------------------------------------------- macro tiling
      wire [MACRO_COLS*MACRO_WIDTH-1:0] wdata_pad;
      wire [MACRO_COLS*MACRO_WIDTH-1:0] rdata_row [0:MACRO_ROWS-1];
      wire [                 ROW_W-1:0] row_sel;
      reg  [                 ROW_W-1:0] row_sel_q;

      assign wdata_pad = {{(MACRO_COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata_i};
      if (MACRO_ROWS > 1) begin : g_row_sel
        assign row_sel = addr_i[ADDR_W-1:MACRO_AW];
      end else begin : g_row_one
        assign row_sel = 1'b0;
      end

      always @(posedge clk_i) begin
        if (en_i && !we_i) begin
          row_sel_q <= row_sel;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < MACRO_ROWS; row = row + 1) begin : g_row
        wire row_en = en_i && (row_sel == row);
        for (col = 0; col < MACRO_COLS; col = col + 1) begin : g_col
          nk_macro_sp #(
              .DEPTH(MACRO_DEPTH),
              .WIDTH(MACRO_WIDTH)
          ) u_macro (
              .clk_i  (clk_i),
              .ce_i   (row_en),
              .we_i   (we_i),
              .addr_i (addr_i[MACRO_AW-1:0]),
              .wdata_i(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_o(rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rdata_o = rdata_row[row_sel_q][WIDTH-1:0];

    end
  endgenerate

endmodule
