// ============================================================================
// nk_rtr_arb_prove.sv : proof harness of the router arbiter and age compare
// ============================================================================

module nk_rtr_arb_prove #(
    parameter int N      = 5,
    parameter bit SHARED = 1'b0
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic [  N-1:0] req_i,
    input logic [N*6-1:0] age_i
);

  localparam logic [5:0] AGE_MAX = 6'd63;

  logic [  N-1:0] gnt;
  logic [N*N-1:0] older;

  nk_rtr_age #(
      .N(N)
  ) u_age (
      .age_i  (age_i),
      .older_o(older)
  );

  nk_rtr_arb #(
      .N(N)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (req_i),
      .older_i (older),
      .update_i(|gnt),
      .gnt_o   (gnt)
  );

  // ---------------------------------------------------------------- reset
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always @(*) begin
    assume (rst_ni == started_q);
  end

  // ---------------------------------------------------------------- grant shape
  always @(*) begin
    if (rst_ni) begin
      assert ((gnt & ~req_i) == '0);
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((req_i == '0) || (gnt != '0));
    end
  end

  // ---------------------------------------------------------------- oldest first
  for (genvar a = 0; a < N; a++) begin : g_oldest
    for (genvar b = 0; b < N; b++) begin : g_other
      always @(*) begin
        if (rst_ni && gnt[a] && req_i[b]) assert (age_i[a*6+:6] >= age_i[b*6+:6]);
      end
    end
  end

  // ---------------------------------------------------------------- rotating tie break
  // Among equal ages the winner is the requester nearest the pointer, and a
  // used grant moves the pointer to the requester after the winner.
  localparam int PTR_W = (N > 1) ? $clog2(N) : 1;

  function automatic int rank(int idx, logic [PTR_W-1:0] ptr);
    rank = (idx + N - int'(ptr)) % N;
  endfunction

  logic [PTR_W-1:0] ptr_next;

  always @(*) begin
    ptr_next = u_arb.arb_ptr_q;
    for (int k = 0; k < N; k++) begin
      if (gnt[k]) ptr_next = PTR_W'((k + 1) % N);
    end
  end

  for (genvar a = 0; a < N; a++) begin : g_tie
    for (genvar b = 0; b < N; b++) begin : g_other
      if (a != b) begin : g_pair
        always @(*) begin
          if (rst_ni && gnt[a] && req_i[b] && age_i[a*6+:6] == age_i[b*6+:6])
            assert (rank(a, u_arb.arb_ptr_q) < rank(b, u_arb.arb_ptr_q));
        end
      end
    end
  end

  logic [PTR_W-1:0] ptr_next_q;
  logic             used_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_next_q <= '0;
      used_q     <= 1'b0;
    end else begin
      ptr_next_q <= ptr_next;
      used_q     <= |gnt;
    end
  end

  always @(*) begin
    if (rst_ni && used_q) assert (u_arb.arb_ptr_q == ptr_next_q);
  end

  // ---------------------------------------------------------------- bounded wait
  // A requester at the saturated age loses at most N - 1 times in a row.
  for (genvar k = 0; k < N; k++) begin : g_wait
    logic [3:0] wait_q;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) wait_q <= '0;
      else if (req_i[k] && age_i[k*6+:6] == AGE_MAX && !gnt[k]) wait_q <= wait_q + 1'b1;
      else wait_q <= '0;
    end

    always @(*) begin
      if (rst_ni) assert (wait_q < N);
    end
  end

  // ---------------------------------------------------------------- shared eligibility
  // VC allocation asks one arbiter per output VC, and every head that wants
  // it sees the same free VC and credit. A pending head therefore requests
  // in every cycle in which any head requests, and at the saturated age it
  // loses at most N - 1 times before its grant.
  logic [2:0] victim;
  logic       victim_req;
  logic       victim_gnt;
  logic [5:0] victim_age;
  logic [5:0] victim_age_q;
  logic       pending_q;
  logic [3:0] lost_q;

  always @(posedge clk_i) victim <= victim;

  always @(*) begin
    victim_req = 1'b0;
    victim_gnt = 1'b0;
    victim_age = '0;
    for (int k = 0; k < N; k++) begin
      if (victim == k[2:0]) begin
        victim_req = req_i[k];
        victim_gnt = gnt[k];
        victim_age = age_i[k*6+:6];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      lost_q       <= '0;
      victim_age_q <= '0;
    end else if (victim_gnt) begin
      pending_q <= 1'b0;
      lost_q    <= '0;
    end else if (victim_req) begin
      pending_q    <= 1'b1;
      victim_age_q <= victim_age;
      if (victim_age == AGE_MAX) lost_q <= lost_q + 1'b1;
    end
  end

  // The age of a waiting head only grows.
  always @(*) begin
    if (SHARED) begin
      assume (victim < N);
      if (rst_ni && pending_q && req_i != '0) assume (victim_req);
      if (rst_ni && pending_q) assume (victim_age >= victim_age_q);
      if (rst_ni) assert (lost_q < N);
    end
  end

endmodule
