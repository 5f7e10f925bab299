// ============================================================================
// nk_smem_arb_prove.sv : proof harness of the bank arbiter
// ============================================================================

module nk_smem_arb_prove #(
    parameter int CHECK      = 0,
    parameter int WEIGHT_MAX = 1,
    parameter bit ZERO_COST  = 1'b0,
    parameter bit STABLE     = 1'b0,
    parameter bit LOCAL_HOLD = 1'b0,
    parameter bit REACH      = 1'b0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 6:0] src_valid_i,
    input logic [55:0] src_want_i,
    input logic [55:0] src_row_i,
    input logic [34:0] src_cost_i,
    input logic [ 7:0] bank_busy_i,
    input logic [ 7:0] bank_hold_i,
    input logic        snap_i
);

  localparam int CHECK_TURNS = 0;
  localparam int CHECK_TURN = 1;
  localparam int CHECK_LASSO = 2;
  localparam int CHECK_HEAD = 3;

  localparam int SRCS = 7;
  localparam int BANKS = 8;
  localparam int PARTS = 4;
  localparam int ROW_W = 11;
  localparam int COST_W = 5;
  localparam int SRC_CORE = 0;
  localparam int SRC_REFILL = 1;
  localparam int SRC_VECTOR = 2;
  localparam int SRC_HOME = 3;

  // ---------------------------------------------------------------- reset
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always @(*) begin
    assume (rst_ni == started_q);
  end

  // ---------------------------------------------------------------- configuration
  // Registers without reset hold values that the solver picks once.
  logic [        1:0] own_part;
  logic [PARTS*8-1:0] weight;
  logic [        2:0] victim;

  always @(posedge clk_i) begin
    own_part <= own_part;
    weight   <= weight;
    victim   <= victim;
  end

  always @(*) begin
    assume (victim < SRCS);
    for (int p = 0; p < PARTS; p++) assume (weight[p*8+:8] <= WEIGHT_MAX);
  end

  // ---------------------------------------------------------------- arbiter
  // Rows are cut to their low bit, which keeps every same-row and
  // different-row case of the hazard check.
  logic [SRCS*BANKS*ROW_W-1:0] row_full;
  logic [     BANKS*ROW_W-1:0] hold_row_full;
  logic [           BANKS-1:0] hold_row_q;
  logic [            SRCS-1:0] grant;
  logic [           BANKS-1:0] g_valid;
  logic [     BANKS*ROW_W-1:0] g_row;

  for (genvar k = 0; k < SRCS * BANKS; k++) begin : g_row_cut
    assign row_full[k*ROW_W+:ROW_W] = {{(ROW_W - 1) {1'b0}}, src_row_i[k]};
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_hold_row
    assign hold_row_full[b*ROW_W+:ROW_W] = {{(ROW_W - 1) {1'b0}}, hold_row_q[b]};
  end

  nk_smem_arb u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .own_part_i     (own_part),
      .weight_i       (weight),
      .src_valid_i    (src_valid_i),
      .src_want_i     (src_want_i),
      .src_row_i      (row_full),
      .src_cost_i     (src_cost_i),
      .src_op_i       ('0),
      .src_mask_i     ('0),
      .src_wdata_i    ('0),
      .src_hart_i     ('0),
      .src_is_hart_i  ('0),
      .bank_busy_i    (bank_busy_i),
      .bank_hold_i    (bank_hold_i),
      .bank_hold_row_i(hold_row_full),
      .grant_o        (grant),
      .g_valid_o      (g_valid),
      .g_row_o        (g_row),
      .g_op_o         (),
      .g_mask_o       (),
      .g_wdata_o      (),
      .g_hart_o       (),
      .g_is_hart_o    (),
      .g_src_o        ()
  );

  // ---------------------------------------------------------------- bank pipelines
  // Any granted word may be a read-modify-write. It then holds its row in
  // the next cycle and may take the port for its write back in the cycle
  // after, as in nk_smem_bank, where a failed SC skips the write back.
  logic [BANKS-1:0] granted_q;
  logic [BANKS-1:0] hold_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q  <= '0;
      hold_q     <= '0;
      hold_row_q <= '0;
    end else begin
      granted_q <= g_valid;
      hold_q    <= bank_hold_i;
      for (int b = 0; b < BANKS; b++) hold_row_q[b] <= g_row[b*ROW_W];
    end
  end

  always @(*) begin
    assume ((bank_hold_i & ~granted_q) == '0);
    assume ((bank_busy_i & ~hold_q) == '0);
  end

  // ---------------------------------------------------------------- request shapes
  // One bank cycle per word and two per read-modify-write word. The core
  // names one bank and a refill all eight. ZERO_COST lets the vector port
  // and the home queues send a write whose mask is zero, which names no
  // word at all.
  function automatic int words(logic [BANKS-1:0] want);
    words = 0;
    for (int b = 0; b < BANKS; b++) words += int'(want[b]);
  endfunction

  for (genvar s = 0; s < SRCS; s++) begin : g_shape
    wire [ BANKS-1:0] want = src_want_i[s*BANKS+:BANKS];
    wire [COST_W-1:0] cost = src_cost_i[s*COST_W+:COST_W];

    always @(*) begin
      assume (int'(cost) >= words(want) && int'(cost) <= 2 * words(want));
      if (!ZERO_COST || s < SRC_VECTOR) assume (want != '0);
      if (s == SRC_CORE) assume (want != '0 && (want & (want - 1'b1)) == '0);
      if (s == SRC_REFILL) assume (want == '1 && cost == 5'd8);
    end
  end

  // ---------------------------------------------------------------- request lifetime
  // A request keeps its fields from its first cycle as a source until it
  // is granted. Section 8.9 lets it stop being a source meanwhile, when
  // hrsp_space_i falls or the bucket cannot pay. STABLE forbids that for
  // every source while the victim waits, or at all times for the turn
  // length and the first source, and LOCAL_HOLD for the three tile port
  // sources at all times.
  logic [       SRCS-1:0] pend_q;
  logic [       SRCS-1:0] wait_q;
  logic [ SRCS*BANKS-1:0] want_q;
  logic [ SRCS*BANKS-1:0] row_q;
  logic [SRCS*COST_W-1:0] cost_q;
  logic                   victim_wait;
  logic                   victim_wait_q;

  for (genvar s = 0; s < SRCS; s++) begin : g_life
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q[s]                <= 1'b0;
        wait_q[s]                <= 1'b0;
        want_q[s*BANKS+:BANKS]   <= '0;
        row_q[s*BANKS+:BANKS]    <= '0;
        cost_q[s*COST_W+:COST_W] <= '0;
      end else begin
        wait_q[s] <= src_valid_i[s] && !grant[s];
        if (src_valid_i[s]) pend_q[s] <= !grant[s];
        if (!pend_q[s]) begin
          want_q[s*BANKS+:BANKS]   <= src_want_i[s*BANKS+:BANKS];
          row_q[s*BANKS+:BANKS]    <= src_row_i[s*BANKS+:BANKS];
          cost_q[s*COST_W+:COST_W] <= src_cost_i[s*COST_W+:COST_W];
        end
      end
    end

    always @(*) begin
      if (rst_ni && pend_q[s] && src_valid_i[s]) begin
        assume (src_want_i[s*BANKS+:BANKS] == want_q[s*BANKS+:BANKS]);
        assume (src_row_i[s*BANKS+:BANKS] == row_q[s*BANKS+:BANKS]);
        assume (src_cost_i[s*COST_W+:COST_W] == cost_q[s*COST_W+:COST_W]);
      end
      if (rst_ni && wait_q[s] && (victim == s[2:0] || (LOCAL_HOLD && s < SRC_HOME)
                                  || (STABLE && (victim_wait_q || CHECK == CHECK_TURN || CHECK == CHECK_HEAD))))
        assume (src_valid_i[s]);
    end
  end

  // ---------------------------------------------------------------- victim
  // Any one source, which stays a source until it is granted
  logic victim_valid;
  logic victim_grant;

  always @(*) begin
    victim_valid = 1'b0;
    victim_grant = 1'b0;
    for (int s = 0; s < SRCS; s++) begin
      if (victim == s[2:0]) begin
        victim_valid = src_valid_i[s];
        victim_grant = grant[s];
      end
    end
  end

  assign victim_wait = victim_valid && !victim_grant;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) victim_wait_q <= 1'b0;
    else victim_wait_q <= victim_wait;
  end

  // ---------------------------------------------------------------- turns during a wait
  // Turns of each partition that overlap one wait of the victim, the one in
  // progress when the wait begins included
  if (CHECK == CHECK_TURNS) begin : g_turns
    logic       turn_start_q;
    logic [2:0] turns_q      [PARTS];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        turn_start_q <= 1'b0;
        for (int p = 0; p < PARTS; p++) turns_q[p] <= '0;
      end else begin
        turn_start_q <= u_arb.rotate && u_arb.next_found;
        for (int p = 0; p < PARTS; p++) begin
          if (!victim_wait) turns_q[p] <= '0;
          else if ((!victim_wait_q || turn_start_q) && u_arb.cur_q == p[1:0] && turns_q[p] != 3'd7)
            turns_q[p] <= turns_q[p] + 1'b1;
        end
      end
    end

    always @(*) begin
      if (rst_ni) begin
        for (int p = 0; p < PARTS; p++) assert (turns_q[p] <= 3'd4);
      end
    end
  end

  // ---------------------------------------------------------------- turn length
  // At most 48 x W cycles from the cycle a partition becomes current to the
  // cycle the arbiter moves on, a weight of 0 read as 1
  if (CHECK == CHECK_TURN) begin : g_turn
    logic [ 7:0] cur_weight;
    logic [15:0] turn_q;

    assign cur_weight = weight[u_arb.cur_q*8+:8];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) turn_q <= '0;
      else if (u_arb.rotate) turn_q <= '0;
      else turn_q <= turn_q + 1'b1;
    end

    always @(*) begin
      if (rst_ni) assert (int'(turn_q) < 48 * ((cur_weight == 8'd0) ? 1 : int'(cur_weight)));
    end
  end

  // ---------------------------------------------------------------- first source in a turn
  // The turn length in two steps: the first source of the current partition
  // waits at most two cycles in a row, and a turn grants it at most 16 x W
  // times. Every cycle of a turn is one of the two, so a turn lasts at most
  // 48 x W cycles.
  if (CHECK == CHECK_HEAD) begin : g_head
    logic [7:0] cur_weight;
    logic [1:0] wait_q;
    logic [8:0] granted_q;
    wire        head_granted = u_arb.head_found && !u_arb.head_wait;

    assign cur_weight = weight[u_arb.cur_q*8+:8];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q    <= '0;
        granted_q <= '0;
      end else if (u_arb.rotate) begin
        wait_q    <= '0;
        granted_q <= '0;
      end else begin
        wait_q <= u_arb.head_wait ? wait_q + 1'b1 : 2'd0;
        if (head_granted) granted_q <= granted_q + 1'b1;
      end
    end

    always @(*) begin
      if (rst_ni) begin
        if (u_arb.head_wait) assert (wait_q < 2'd2);
        if (u_arb.waiting[u_arb.cur_q]) assert (u_arb.head_found);
        if (head_granted)
          assert (int'(granted_q) < 16 * ((cur_weight == 8'd0) ? 1 : int'(cur_weight)));
      end
    end
  end

  // ---------------------------------------------------------------- lasso
  // The state of the arbiter and of everything that constrains the inputs
  // is copied in one cycle of a wait. Reaching the same state again with the
  // victim still waiting repeats forever under the same inputs, which is
  // starvation. It is written as an assertion because abc bmc3, the faster
  // engine here, checks assertions and not covers.
  if (CHECK == CHECK_LASSO) begin : g_lasso
    localparam int STATE_W = 2 + 2 + 14 + 4 * 8 + SRCS + SRCS * COST_W + 2 + COST_W + 3 * BANKS
                             + SRCS * (2 + 2 * BANKS + COST_W) + 1;

    logic [STATE_W-1:0] state;
    logic [STATE_W-1:0] snap_state_q;
    logic               snap_q;
    logic               snap_wait_q;
    logic               looped_q;
    logic [        1:0] wait_count_q;

    assign state = {
      u_arb.cur_q,
      u_arb.loc_q,
      u_arb.credit_q,
      u_arb.debt_q[0],
      u_arb.debt_q[1],
      u_arb.debt_q[2],
      u_arb.debt_q[3],
      u_arb.charged_q,
      u_arb.charged_cost_q,
      u_arb.charged_part_q,
      u_arb.left_q,
      granted_q,
      hold_q,
      hold_row_q,
      pend_q,
      wait_q,
      want_q,
      row_q,
      cost_q,
      victim_wait_q
    };

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        snap_q       <= 1'b0;
        snap_wait_q  <= 1'b0;
        snap_state_q <= '0;
        looped_q     <= 1'b0;
        wait_count_q <= '0;
      end else if (!snap_q) begin
        if (snap_i && victim_wait) begin
          snap_q       <= 1'b1;
          snap_wait_q  <= 1'b1;
          snap_state_q <= state;
        end
      end else begin
        snap_wait_q <= snap_wait_q && victim_wait;
        looped_q    <= 1'b1;
        if (wait_count_q != 2'd3) wait_count_q <= wait_count_q + 1'b1;
      end
    end

    always @(*) begin
      // REACH covers a victim that still waits three cycles after the copy,
      // to show that the environment of the search is not empty.
      if (rst_ni && REACH) cover (looped_q && snap_wait_q && victim_wait && wait_count_q == 2'd3);
      if (rst_ni && !REACH) assert (!(looped_q && snap_wait_q && victim_wait && state == snap_state_q));
    end
  end

endmodule
