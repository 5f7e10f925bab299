// ============================================================================
// nk_ram_1r1w.v : one-read one-write RAM wrapper, flops or macro
// ============================================================================

module nk_ram_1r1w (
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

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_BITS = 4096;

  // ---------------------------------------------------------------- macro choice
  localparam MACRO_DEPTH = (DEPTH % 128 == 0) ? 128 :
                           (DEPTH % 64 == 0)  ? 64  :
                           (DEPTH % 32 == 0)  ? 32  : 0;
  localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam MACRO_ROWS = (MACRO_DEPTH == 0) ? 1 : DEPTH / MACRO_DEPTH;
  localparam MACRO_COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam MACRO_AW = (MACRO_DEPTH > 1) ? $clog2(MACRO_DEPTH) : 1;
  localparam ROW_W = (MACRO_ROWS > 1) ? $clog2(MACRO_ROWS) : 1;

  input wire clk_i;
  input wire re_i;
  input wire [ADDR_W-1:0] raddr_i;
  output wire [WIDTH-1:0] rdata_o;
  input wire we_i;
  input wire [ADDR_W-1:0] waddr_i;
  input wire [WIDTH-1:0] wdata_i;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flop

      // ---------------------------------------------------------------- flop array
      // Every row and the read register load through a clock gate of their
      // own, so no stored bit needs a load multiplexer. A read of the word
      // being written returns the old contents.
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
            .en_i (we_i && (waddr_i == ROW_ADDR)),
            .clk_o(clk_row)
        );

        always @(posedge clk_row) begin
          word_q <= wdata_i;
        end

        assign words[row*WIDTH+:WIDTH] = word_q;
        assign read_row[row]           = (raddr_i == ROW_ADDR);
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
          .en_i (re_i),
          .clk_o(clk_read)
      );

      always @(posedge clk_read) begin
        rdata_q <= read_word;
      end

      assign rdata_o = rdata_q;

    end else begin : g_macro

      // ---------------------------------------------------------------- macro tiling
      wire [MACRO_COLS*MACRO_WIDTH-1:0] wdata_pad;
      wire [MACRO_COLS*MACRO_WIDTH-1:0] rdata_row  [0:MACRO_ROWS-1];
      wire [                 ROW_W-1:0] rrow_sel;
      wire [                 ROW_W-1:0] wrow_sel;
      reg  [                 ROW_W-1:0] rrow_sel_q;

      assign wdata_pad = {{(MACRO_COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata_i};
      if (MACRO_ROWS > 1) begin : g_row_sel
        assign rrow_sel = raddr_i[ADDR_W-1:MACRO_AW];
        assign wrow_sel = waddr_i[ADDR_W-1:MACRO_AW];
      end else begin : g_row_one
        assign rrow_sel = 1'b0;
        assign wrow_sel = 1'b0;
      end

      always @(posedge clk_i) begin
        if (re_i) begin
          rrow_sel_q <= rrow_sel;
        end
      end

      genvar row;
      genvar col;
      for (row = 0; row < MACRO_ROWS; row = row + 1) begin : g_row
        wire row_re = re_i && (rrow_sel == row);
        wire row_we = we_i && (wrow_sel == row);
        for (col = 0; col < MACRO_COLS; col = col + 1) begin : g_col
          nk_macro_1r1w #(
              .DEPTH(MACRO_DEPTH),
              .WIDTH(MACRO_WIDTH)
          ) u_macro (
              .clk_i  (clk_i),
              .re_i   (row_re),
              .raddr_i(raddr_i[MACRO_AW-1:0]),
              .rdata_o(rdata_row[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
              .we_i   (row_we),
              .waddr_i(waddr_i[MACRO_AW-1:0]),
              .wdata_i(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rdata_o = rdata_row[rrow_sel_q][WIDTH-1:0];

    end
  endgenerate

endmodule
