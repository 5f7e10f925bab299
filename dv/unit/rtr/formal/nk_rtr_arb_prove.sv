// ============================================================================
// nk_rtr_arb_prove.sv : proof harness of the router arbiter and age compare
// ============================================================================

module nk_rtr_arb_prove #(
    parameter int N = 5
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

endmodule
