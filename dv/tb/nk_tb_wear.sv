// ============================================================================
// nk_tb_wear.sv : lane wear-out model bound into nk_lane_array
// ============================================================================
module nk_tb_wear (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       tst_valid_i,
    input logic [2:0] tst_slot_i,
    input logic [1:0] tst_cmd_i,
    input logic       tst_done_i,
    input logic [1:0] tst_result_i
);
  import nk_tb_pkg::*;

  localparam logic [1:0] CMD_ARM = 2'd1;
  localparam logic [1:0] RESULT_PASS = 2'd0;
  localparam logic [1:0] RESULT_FAIL = 2'd1;
  localparam logic [1:0] RESULT_ABORTED = 2'd2;
  localparam int SLOTS = 5;
  localparam int WEAR_ARGS = 2;

  // ---------------------------------------------------------------- settings
  // +wear0=TILE,SLOT,MODE[,FIRST] and +wear1=... name a worn lane. MODE is
  // "fast" (wrong at fast steps only) or "every" (wrong at every step); the
  // lane is worn from its FIRST test on (1 by default).
  int tile;
  bit worn[SLOTS];
  bit fast_only[SLOTS];
  int unsigned first_test[SLOTS];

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
    return wear_tile >= 0 && wear_tile < 16 && slot >= 0 && slot < SLOTS && first >= 1;
  endfunction

  // The tile is the generate index of g_tile[t] in the instance path.
  initial begin
    string text[WEAR_ARGS];
    int wear_tile;
    int slot;
    bit fast;
    int unsigned first;
    tile = path_index($sformatf("%m"));
    void'($value$plusargs("wear0=%s", text[0]));
    void'($value$plusargs("wear1=%s", text[1]));
    for (int n = 0; n < WEAR_ARGS; n++) begin
      if (text[n].len() == 0) continue;
      if (!parse_wear(text[n], wear_tile, slot, fast, first))
        $fatal(1, "nk_tb_wear: cannot read +wear%0d=%s", n, text[n]);
      if (tile < 0) $fatal(1, "nk_tb_wear: no tile index in %m");
      if (wear_tile == tile) begin
        worn[slot]       = 1;
        fast_only[slot]  = fast;
        first_test[slot] = first;
        $display("nk_tb_wear: tile %0d slot %0d worn %s from test %0d", tile, slot,
                 fast ? "at fast steps" : "at every step", first);
      end
    end
  end

  // ---------------------------------------------------------------- tests of each slot
  // A FAIL is retested once at step 0 before anything else is tested in the
  // lane, so the answer after a FAIL is the retest. A fast-step lane is
  // wrong in every test but a retest, which needs a step list without 0.
  logic [2:0] armed_slot;
  bit retest_next[SLOTS];
  int unsigned tests[SLOTS];
  int unsigned forced[SLOTS];

  always @(posedge clk_i) begin
    if (rst_ni && tst_valid_i && tst_cmd_i == CMD_ARM) armed_slot = tst_slot_i;
  end

  // ---------------------------------------------------------------- force
  // The answer is forced to FAIL from the falling edge inside its one-cycle
  // pulse to the next falling edge, so nk_tile registers the forced value.
  bit forcing = 0;

  always @(negedge clk_i) begin
    if (forcing) begin
      release nk_lane_array.tst_result_o;
      forcing = 0;
    end
    if (!rst_ni) begin
      foreach (retest_next[s]) retest_next[s] = 0;
    end else if (tst_done_i && armed_slot < SLOTS) begin
      automatic int slot = int'(armed_slot);
      automatic bit retest = retest_next[slot];
      if (tst_result_i == RESULT_ABORTED) begin
        retest_next[slot] = 0;
      end else begin
        tests[slot]++;
        retest_next[slot] = 0;
        if (worn[slot] && tests[slot] >= first_test[slot] && !(fast_only[slot] && retest)) begin
          if (tst_result_i == RESULT_PASS) begin
            force nk_lane_array.tst_result_o = RESULT_FAIL;
            forcing = 1;
            forced[slot]++;
          end
          if (!retest) retest_next[slot] = 1;
        end else if (tst_result_i == RESULT_FAIL && !retest) begin
          retest_next[slot] = 1;
        end
      end
    end
  end

  final begin
    for (int s = 0; s < SLOTS; s++) begin
      if (worn[s])
        $display(
            "nk_tb_wear: tile %0d slot %0d: %0d tests answered, %0d forced",
            tile,
            s,
            tests[s],
            forced[s]
        );
    end
  end

endmodule
