// ============================================================================
// nk_smem_arb_prove.sv : proof harness of the bank arbiter
// ============================================================================

module nk_smem_arb_prove #(
    parameter int CHECK      = 0,
    parameter bit ZERO_COST  = 1'b0,
    parameter bit STABLE     = 1'b0,
    parameter bit LOCAL_HOLD = 1'b0,
    parameter bit REACH      = 1'b0,
    parameter int PART       = 0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 6:0] src_valid_i,
    input logic [55:0] src_want_i,
    input logic [55:0] src_row_i,
    input logic [34:0] src_cost_i,
    input logic [27:0] src_op_i,
    input logic [ 7:0] bank_busy_i,
    input logic [ 7:0] bank_hold_i,
    input logic        snap_i
);

  localparam int CHECK_TURNS = 0;
  localparam int CHECK_BOUND = 1;
  localparam int CHECK_LASSO = 2;
  localparam int CHECK_AMO = 3;

  localparam int SRCS = 7;
  localparam int BANKS = 8;
  localparam int PARTS = 4;
  localparam int ROW_W = 11;
  localparam int COST_W = 5;
  localparam int OP_W = 4;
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
  // Registers without reset hold values that the solver picks once, every
  // weight the register allows (0 to 255) included.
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
  end

  // Quantum of a partition in bank cycles, a weight of 0 read as 1
  function automatic int quantum(logic [1:0] part);
    logic [7:0] value;
    value   = weight[part*8+:8];
    quantum = 16 * ((value == 8'd0) ? 1 : int'(value));
  endfunction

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
      .src_op_i       (src_op_i),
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
  // word at all. Operations are free.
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
  // every source while the victim waits, and LOCAL_HOLD for the three tile
  // port sources at all times.
  logic [       SRCS-1:0] pend_q;
  logic [       SRCS-1:0] wait_q;
  logic [ SRCS*BANKS-1:0] want_q;
  logic [ SRCS*BANKS-1:0] row_q;
  logic [SRCS*COST_W-1:0] cost_q;
  logic [  SRCS*OP_W-1:0] op_q;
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
        op_q[s*OP_W+:OP_W]       <= '0;
      end else begin
        wait_q[s] <= src_valid_i[s] && !grant[s];
        if (src_valid_i[s]) pend_q[s] <= !grant[s];
        if (!pend_q[s]) begin
          want_q[s*BANKS+:BANKS]   <= src_want_i[s*BANKS+:BANKS];
          row_q[s*BANKS+:BANKS]    <= src_row_i[s*BANKS+:BANKS];
          cost_q[s*COST_W+:COST_W] <= src_cost_i[s*COST_W+:COST_W];
          op_q[s*OP_W+:OP_W]       <= src_op_i[s*OP_W+:OP_W];
        end
      end
    end

    always @(*) begin
      if (rst_ni && pend_q[s] && src_valid_i[s]) begin
        assume (src_want_i[s*BANKS+:BANKS] == want_q[s*BANKS+:BANKS]);
        assume (src_row_i[s*BANKS+:BANKS] == row_q[s*BANKS+:BANKS]);
        assume (src_cost_i[s*COST_W+:COST_W] == cost_q[s*COST_W+:COST_W]);
        assume (src_op_i[s*OP_W+:OP_W] == op_q[s*OP_W+:OP_W]);
      end
      if (rst_ni && wait_q[s] && (victim == s[2:0] || (LOCAL_HOLD && s < SRC_HOME)
                                  || (STABLE && victim_wait_q)))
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
  // progress included. A turn ends in a cycle of rotate, and while the
  // victim waits its partition waits, so every such cycle starts a turn.
  logic [2:0] ended_q[PARTS];
  logic [2:0] turns  [PARTS];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < PARTS; p++) ended_q[p] <= '0;
    end else begin
      for (int p = 0; p < PARTS; p++) begin
        if (!victim_wait) ended_q[p] <= '0;
        else if (u_arb.rotate && u_arb.cur_q == p[1:0] && ended_q[p] != 3'd7)
          ended_q[p] <= ended_q[p] + 1'b1;
      end
    end
  end

  always @(*) begin
    for (int p = 0; p < PARTS; p++) turns[p] = ended_q[p] + 3'((u_arb.cur_q == p[1:0]) && ended_q[p] != 3'd7);
  end

  // Task turns cuts u_arb.credit_left to a free value in every cycle, so a
  // turn may end at any grant of its first source. The four turns then hold
  // for any credit and so for every weight.
  if (CHECK == CHECK_TURNS) begin : g_turns
    always @(*) begin
      if (rst_ni && victim_wait) begin
        for (int p = 0; p < PARTS; p++) assert (turns[p] <= 3'd4);
      end
    end
  end

  // ---------------------------------------------------------------- wait bound
  // A turn is counted from one cycle of rotate to the next. The proof comes
  // in three parts, each a task that takes the parts before it as proved:
  // the grants of the first source with the credit and hazard waits behind
  // them (PART 0), the turn length (PART 1) and the wait (PART 2).
  if (CHECK == CHECK_BOUND) begin : g_bound
    wire         head_grant = u_arb.head_found && !u_arb.head_wait;
    wire  [ 1:0] cur = u_arb.cur_q;
    logic [15:0] cur_quantum;
    logic [15:0] head_grants_q;
    logic [15:0] turn_q;
    logic [ 1:0] head_wait_q;

    assign cur_quantum = 16'(quantum(cur));

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_grants_q <= '0;
        turn_q        <= '0;
        head_wait_q   <= '0;
      end else if (u_arb.rotate) begin
        head_grants_q <= '0;
        turn_q        <= '0;
        head_wait_q   <= '0;
      end else begin
        if (head_grant) head_grants_q <= head_grants_q + 1'b1;
        turn_q      <= turn_q + 1'b1;
        head_wait_q <= u_arb.head_wait ? head_wait_q + 1'b1 : 2'd0;
      end
    end

    // Grants of the first source, at 16 bits to keep the solver's adders
    // short
    logic signed [15:0] credit_now;
    logic signed [15:0] credit_reg;
    logic signed [15:0] credit_limit;
    logic               grants_ok;

    always @(*) begin
      credit_now   = 16'(signed'(u_arb.credit_left));
      credit_reg   = 16'(signed'(u_arb.credit_q));
      credit_limit = signed'(cur_quantum - head_grants_q);
      grants_ok = (!u_arb.waiting[cur] || u_arb.head_found)
                && head_wait_q <= 2'd2 && (!u_arb.head_wait || head_wait_q < 2'd2)
                && (head_wait_q == 2'd0 || granted_q == '0)
                && (head_wait_q != 2'd2 || hold_q == '0)
                && head_grants_q < cur_quantum
                && credit_now <= credit_limit
                && credit_reg >= -16'sd2048 && credit_now >= -16'sd2048;
    end

    // Turn length
    wire turn_ok = turn_q <= 16'(3 * head_grants_q + 16'(head_wait_q)) && turn_q < 16'(3 * cur_quantum);

    // Wait. Each partition starts a wait with a budget of four turns of 48 x W
    // cycles, and every cycle of the wait is taken from the budget of the
    // current partition. The budget of the current partition always holds
    // the rest of its turn, so it never runs out, and the wait is at most
    // the sum of the budgets, 192 x (W(0) + W(1) + W(2) + W(3)) cycles.
    // Task bound_wait cuts rotate and the grants to free values, which the
    // turn length and the four turns then constrain.
    function automatic logic [15:0] times(logic [2:0] count, logic [15:0] value);
      case (count)
        3'd0: times = '0;
        3'd1: times = value;
        3'd2: times = 16'(2 * value);
        3'd3: times = 16'(3 * value);
        default: times = 16'(4 * value);
      endcase
    endfunction

    logic [15:0] budget_q[PARTS];
    logic        wait_ok;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int p = 0; p < PARTS; p++) budget_q[p] <= 16'(12 * quantum(2'(p)));
      end else begin
        for (int p = 0; p < PARTS; p++) begin
          if (!victim_wait) budget_q[p] <= 16'(12 * quantum(2'(p)));
          else if (cur == p[1:0]) budget_q[p] <= budget_q[p] - 1'b1;
        end
      end
    end

    always @(*) begin
      wait_ok = 1'b1;
      for (int p = 0; p < PARTS; p++) begin
        logic [15:0] turn_cycles;
        turn_cycles = 16'(3 * quantum(2'(p)));
        if (!victim_wait_q && budget_q[p] != 16'(12 * quantum(2'(p)))) wait_ok = 1'b0;
        if (victim_wait && cur != p[1:0] && budget_q[p] < times(3'd4 - turns[p], turn_cycles)) wait_ok = 1'b0;
        if (victim_wait && cur == p[1:0]
            && budget_q[p] < times(3'd4 - turns[p], turn_cycles) + turn_cycles - turn_q) wait_ok = 1'b0;
        if (victim_wait && cur == p[1:0] && budget_q[p] == '0) wait_ok = 1'b0;
      end
    end

    always @(*) begin
      if (rst_ni && victim_wait && PART == 2) begin
        for (int p = 0; p < PARTS; p++) assume (turns[p] <= 3'd4);
      end
      if (rst_ni) begin
        if (PART == 0) assert (grants_ok);
        if (PART == 1) assume (grants_ok);
        if (PART == 1) assert (turn_ok);
        if (PART == 2) assume (turn_ok);
        if (PART == 2 && !REACH) assert (wait_ok);

        // REACH covers a wait that goes on after a turn of the current
        // partition has ended, to show that the assumptions leave such
        // waits in place.
        if (PART == 2 && REACH) cover (victim_wait && victim_wait_q && turns[cur] == 3'd2);
      end
    end
  end

  // ---------------------------------------------------------------- AMO unit
  // At most one granted source carries an AMO in a cycle
  if (CHECK == CHECK_AMO) begin : g_amo
    int amo_grants;

    always @(*) begin
      amo_grants = 0;
      for (int s = 0; s < SRCS; s++) begin
        if (grant[s] && src_op_i[s*OP_W+:OP_W] >= 4'd5 && src_op_i[s*OP_W+:OP_W] <= 4'd13) amo_grants++;
      end
      if (rst_ni) assert (amo_grants <= 1);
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
                             + SRCS * (2 + 2 * BANKS + COST_W + OP_W) + 1;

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
      op_q,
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
