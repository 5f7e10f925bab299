// ============================================================================
// nk_tb_wear.sv : lane wear-out model bound into nk_lane
// ============================================================================
// The captured test result of the lane, forced from inside nk_lane because
// nk_tile is a hierarchical block of the Verilator build.
`define NK_TB_WEAR_POINT nk_lane.tst_cap_q

module nk_tb_wear (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clk_test_i,
    input logic [3:0] tile_i,
    input logic [2:0] slot_i,
    input logic       window_i
);
  localparam realtime NOMINAL_PERIOD = 2.5ns;
  localparam int RELEASE_DELAY = 2;
  localparam int WEAR_ARGS = 2;

  // ---------------------------------------------------------------- settings
  // +wear0=TILE,SLOT,MODE[,FIRST] and +wear1=... name a worn lane. MODE is
  // "fast" (wrong only while clk_test_i runs above 400 MHz) or "every" (wrong
  // at every step); the lane is worn from its FIRST test on (1 by default).
  bit worn = 0;
  bit fast_only = 0;
  int unsigned first_test = 1;

  function automatic bit parse_wear(string text, output int tile, output int slot,
                                    output bit fast, output int unsigned first);
    string fields[4];
    int count = 0;
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (count < 4) fields[count] = text.substr(start, i - 1);
        count++;
        start = i + 1;
      end
    end
    if (count < 3 || count > 4) return 0;
    tile  = fields[0].atoi();
    slot  = fields[1].atoi();
    first = count == 4 ? fields[3].atoi() : 1;
    if (fields[2] == "fast") fast = 1;
    else if (fields[2] == "every") fast = 0;
    else return 0;
    return tile >= 0 && tile < 16 && slot >= 0 && slot < 5 && first >= 1;
  endfunction

  initial begin
    string text[WEAR_ARGS];
    int tile;
    int slot;
    bit fast;
    int unsigned first;
    void'($value$plusargs("wear0=%s", text[0]));
    void'($value$plusargs("wear1=%s", text[1]));
    // the identity ports are constant, so they are read after the first edge
    @(posedge clk_i);
    for (int n = 0; n < WEAR_ARGS; n++) begin
      if (text[n].len() == 0) continue;
      if (!parse_wear(text[n], tile, slot, fast, first))
        $fatal(1, "nk_tb_wear: cannot read +wear%0d=%s", n, text[n]);
      if (tile == int'(tile_i) && slot == int'(slot_i)) begin
        worn       = 1;
        fast_only  = fast;
        first_test = first;
        $display("nk_tb_wear: tile %0d slot %0d worn %s from test %0d", tile, slot,
                 fast ? "at fast steps" : "at every step", first);
      end
    end
  end

  // ---------------------------------------------------------------- test clock
  realtime last_edge = 0;
  realtime period = NOMINAL_PERIOD;

  always @(posedge clk_test_i) begin
    period    = $realtime - last_edge;
    last_edge = $realtime;
  end

  // ---------------------------------------------------------------- force
  // The captured result is forced to itself with bit 0 inverted between the
  // capture and the compare, so the compare of the test fails and nothing
  // else sees the change.
  logic [255:0] held;
  logic window_q = 1'b0;
  bit forcing = 0;
  int unsigned tests = 0;
  int unsigned forced = 0;
  int release_count = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      window_q = 1'b0;
      if (forcing) begin
        release `NK_TB_WEAR_POINT;
        forcing = 0;
      end
    end else if (worn) begin
      if (window_i && !window_q) begin
        tests++;
        if (tests >= first_test && (!fast_only || period < NOMINAL_PERIOD - 10ps)) begin
          held = 256'(`NK_TB_WEAR_POINT) ^ 256'd1;
          force `NK_TB_WEAR_POINT = held;
          forcing       = 1;
          release_count = RELEASE_DELAY;
          forced++;
        end
      end else if (forcing && !window_i) begin
        if (release_count == 0) begin
          release `NK_TB_WEAR_POINT;
          forcing = 0;
        end else begin
          release_count--;
        end
      end
      window_q = window_i;
    end
  end

  final begin
    if (worn) $display("nk_tb_wear: tile %0d slot %0d: %0d tests, %0d forced", tile_i, slot_i,
                       tests, forced);
  end

endmodule
