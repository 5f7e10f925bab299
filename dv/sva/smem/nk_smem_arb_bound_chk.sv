// ============================================================================
// nk_smem_arb_bound_chk.sv : bank arbitration bounds and AMO rule
// ============================================================================

module nk_smem_arb_bound_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [  1:0] own_part_i,
    input logic [ 31:0] weight_i,
    input logic [  6:0] src_valid_i,
    input logic [ 55:0] src_want_i,
    input logic [615:0] src_row_i,
    input logic [ 34:0] src_cost_i,
    input logic [ 27:0] src_op_i,
    input logic [  6:0] grant_o,
    input logic [  1:0] cur_q,
    input logic         head_found,
    input logic         head_wait,
    input logic         rotate,
    input logic         next_found
);

  localparam int SRCS = 7;
  localparam int BANKS = 8;
  localparam int PARTS = 4;
  localparam int ROW_W = 11;
  localparam int COST_W = 5;
  localparam int OP_W = 4;
  localparam int REQ_W = BANKS + BANKS * ROW_W + COST_W;

  // ---------------------------------------------------------------- bound
  // 4 x sum over p of 48 x W(p), a weight of 0 read as 1
  int wait_bound;

  always_comb begin
    wait_bound = 0;
    for (int p = 0; p < PARTS; p++) begin
      wait_bound += 4 * 48 * ((weight_i[p*8+:8] == 8'd0) ? 1 : int'(weight_i[p*8+:8]));
    end
  end

  // ---------------------------------------------------------------- AMO unit
  logic [SRCS-1:0] amo;

  for (genvar s = 0; s < SRCS; s++) begin : g_amo
    assign amo[s] = src_op_i[s*OP_W+:OP_W] >= 4'd5 && src_op_i[s*OP_W+:OP_W] <= 4'd13;
  end

  a_one_amo :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(grant_o & amo) <= 1)
  else $error("bank arbiter granted %0d AMOs in one cycle", $countones(grant_o & amo));

  // ---------------------------------------------------------------- turn length
  // A turn runs from one cycle of rotate to the next. Its first source is
  // granted at most 16 x W times, each after at most two cycles of hazard
  // wait, so it lasts at most 48 x W cycles. A turn in which the weights
  // change is not checked, because its credit came from the old weight.
  logic [31:0] turn_weight_q;
  logic        turn_clean_q;
  wire         turn_clean = turn_clean_q && weight_i == turn_weight_q;
  int cur_weight;
  int turn_cycles;
  int head_grants;
  int head_waits;

  assign cur_weight = (weight_i[cur_q*8+:8] == 8'd0) ? 1 : int'(weight_i[cur_q*8+:8]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_weight_q <= '0;
      turn_clean_q  <= 1'b0;
      turn_cycles   <= 0;
      head_grants   <= 0;
      head_waits    <= 0;
    end else if (rotate) begin
      turn_weight_q <= weight_i;
      turn_clean_q  <= 1'b1;
      turn_cycles   <= 0;
      head_grants   <= 0;
      head_waits    <= 0;
    end else begin
      turn_weight_q <= weight_i;
      turn_clean_q  <= turn_clean;
      turn_cycles   <= turn_cycles + 1;
      if (head_found && !head_wait) head_grants <= head_grants + 1;
      head_waits <= head_wait ? head_waits + 1 : 0;
    end
  end

  a_turn_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !turn_clean || turn_cycles < 48 * cur_weight)
  else $error("bank arbiter turn of partition %0d reached %0d cycles", cur_q, turn_cycles + 1);

  a_turn_grants :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !turn_clean || head_grants < 16 * cur_weight)
  else $error("bank arbiter turn of partition %0d granted its first source %0d times", cur_q,
              head_grants + 1);

  a_head_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_wait |-> head_waits < 2)
  else $error("bank arbiter first source waited %0d cycles in a row", head_waits + 1);

  // ---------------------------------------------------------------- turns
  logic turn_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) turn_start_q <= 1'b0;
    else turn_start_q <= rotate && next_found;
  end

  // ---------------------------------------------------------------- withdrawals
  // A source that stops being one before its grant, or changes its request,
  // has withdrawn. The turn count holds only while no source has.
  logic [ SRCS-1:0] pend_q;
  logic [REQ_W-1:0] req_q    [SRCS];
  logic [ SRCS-1:0] withdraw;

  for (genvar s = 0; s < SRCS; s++) begin : g_withdraw
    wire [REQ_W-1:0] req = {
      src_want_i[s*BANKS+:BANKS],
      src_row_i[s*BANKS*ROW_W+:BANKS*ROW_W],
      src_cost_i[s*COST_W+:COST_W]
    };

    assign withdraw[s] = pend_q[s] && (!src_valid_i[s] || req != req_q[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q[s] <= 1'b0;
        req_q[s]  <= '0;
      end else begin
        pend_q[s] <= src_valid_i[s] && !grant_o[s];
        req_q[s]  <= req;
      end
    end
  end

  // ---------------------------------------------------------------- wait per source
  for (genvar s = 0; s < SRCS; s++) begin : g_src
    logic [31:0] weight_q;
    logic [1:0] own_part_q;
    int wait_count;
    logic clean_q;
    int turns[PARTS];

    wire waits = src_valid_i[s] && !grant_o[s];
    wire fresh = !pend_q[s] || withdraw[s] || weight_i != weight_q || own_part_i != own_part_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        weight_q   <= '0;
        own_part_q <= '0;
        wait_count <= 0;
        clean_q    <= 1'b0;
        for (int p = 0; p < PARTS; p++) turns[p] <= 0;
      end else begin
        weight_q   <= weight_i;
        own_part_q <= own_part_i;
        if (!waits) begin
          wait_count <= 0;
          clean_q    <= 1'b0;
          for (int p = 0; p < PARTS; p++) turns[p] <= 0;
        end else begin
          wait_count <= fresh ? 1 : wait_count + 1;
          clean_q    <= (fresh || clean_q) && (withdraw & ~(7'd1 << s)) == '0;
          for (int p = 0; p < PARTS; p++) begin
            if (fresh) turns[p] <= (cur_q == p[1:0]) ? 1 : 0;
            else if (turn_start_q && cur_q == p[1:0]) turns[p] <= turns[p] + 1;
          end
        end
      end
    end

    a_wait_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_count < wait_bound)
    else $error("bank source %0d waited %0d cycles, bound %0d", s, wait_count, wait_bound);

    for (genvar p = 0; p < PARTS; p++) begin : g_part
      a_turns_per_wait :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !clean_q || turns[p] <= 4)
      else $error("bank source %0d waited through %0d turns of partition %0d", s, turns[p], p);
    end
  end

endmodule
