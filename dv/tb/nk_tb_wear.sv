// ============================================================================
// nk_tb_wear.sv : lane wear-out model bound into nk_lane
// ============================================================================
module nk_tb_wear (
    input logic       clk_i,
    input logic       clk_test_i,
    input logic       rst_ni,
    input logic [3:0] tile_i,
    input logic [2:0] slot_i,
    input logic       tst_done_i
);
  import nk_tb_pkg::*;

  localparam int WEAR_ARGS = 2;
  localparam int CAPTURE_W = 129;

  // ---------------------------------------------------------------- settings
  // +wear0=TILE,SLOT,MODE[,FIRST] and +wear1=... name a worn lane. MODE is
  // "fast" (wrong at fast steps only) or "every" (wrong at every step); the
  // lane is worn from its FIRST compared test on (1 by default).
  bit worn = 0;
  bit fast_only = 0;
  int unsigned first_test = 1;

  function automatic bit parse_wear(string text, output int wear_tile, output int slot,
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
    wear_tile = fields[0].atoi();
    slot      = fields[1].atoi();
    first     = count == 4 ? fields[3].atoi() : 1;
    if (fields[2] == "fast") fast = 1;
    else if (fields[2] == "every") fast = 0;
    else return 0;
    return wear_tile >= 0 && wear_tile < 16 && slot >= 0 && slot < 5 && first >= 1;
  endfunction

  // tile_i and slot_i are static straps of the lane, read at the first
  // clock edge because the tile is a block compiled without delays
  string wear_text[WEAR_ARGS];
  bit configured = 0;

  initial begin
    void'($value$plusargs("wear0=%s", wear_text[0]));
    void'($value$plusargs("wear1=%s", wear_text[1]));
  end

  task automatic configure();
    int wear_tile;
    int slot;
    bit fast;
    int unsigned first;
    configured = 1;
    for (int n = 0; n < WEAR_ARGS; n++) begin
      if (wear_text[n].len() == 0) continue;
      if (!parse_wear(wear_text[n], wear_tile, slot, fast, first))
        $fatal(1, "nk_tb_wear: cannot read +wear%0d=%s", n, wear_text[n]);
      if (wear_tile == int'(tile_i) && slot == int'(slot_i)) begin
        worn       = 1;
        fast_only  = fast;
        first_test = first;
        $display("nk_tb_wear: tile %0d slot %0d worn %s from test %0d", tile_i, slot_i,
                 fast ? "at fast steps" : "at every step", first);
      end
    end
  endtask

  // ---------------------------------------------------------------- capture forced
  // The lane's own capture register is forced to the result with bit 0
  // inverted while the lane compares it (u_test.tst_cap_seen_q of Section
  // 17.4 of the specification), so the lane's compare, its answer path and
  // nk_lhm see a wrong datapath result. The tile is compiled as a block of
  // its own and cannot see the clock controller, so a fast step is told by
  // clk_test_i running faster than clk_i. nk_lhm holds the step still while
  // a test is armed.
  logic [CAPTURE_W-1:0] wrong_value;
  bit forcing = 0;
  bit seen_d = 0;
  bit reset_seen = 0;
  int unsigned tests = 0;
  int unsigned forced = 0;
  realtime clk_period = 0;
  realtime test_period = 0;
  realtime clk_last = 0;
  realtime test_last = 0;

  always @(posedge clk_i) begin
    clk_period = $realtime - clk_last;
    clk_last   = $realtime;
  end

  always @(posedge clk_test_i) begin
    test_period = $realtime - test_last;
    test_last   = $realtime;
  end

  function automatic bit fast_step();
    return test_period * 1.02 < clk_period;
  endfunction

  always @(negedge clk_i) begin
    if (!configured) configure();
    // Tests are counted only after the first reset, because the capture
    // flags start from random values.
    if (!rst_ni) begin
      seen_d = 0;
      reset_seen = 1;
      if (forcing) begin
        release nk_lane.u_test.tst_cap_q;
        forcing = 0;
      end
    end else if (reset_seen) begin
      // A worn lane that answers PASS was compared outside the window
      if (worn && tst_done_i && !forcing && nk_lane.tst_result_o == 2'd0 && tests >= first_test &&
          !fast_only)
        $display("nk_tb_wear: tile %0d slot %0d answered PASS with no compare window at %0t",
                 tile_i, slot_i, $time);
      if (forcing && tst_done_i) begin
        release nk_lane.u_test.tst_cap_q;
        forcing = 0;
      end
      if (nk_lane.u_test.tst_cap_seen_q && !seen_d) begin
        tests++;
        if (worn && tests >= first_test && !(fast_only && !fast_step())) begin
          wrong_value = nk_lane.u_test.tst_cap_q;
          wrong_value[0] = !wrong_value[0];
          force nk_lane.u_test.tst_cap_q = wrong_value;
          forcing = 1;
          forced++;
        end
      end
      seen_d = nk_lane.u_test.tst_cap_seen_q;
    end
  end

  final begin
    if (worn)
      $display("nk_tb_wear: tile %0d slot %0d: %0d tests compared, %0d forced", tile_i, slot_i,
               tests, forced);
  end

endmodule
