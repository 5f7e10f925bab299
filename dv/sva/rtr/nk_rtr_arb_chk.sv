// ============================================================================
// nk_rtr_arb_chk.sv : router arbiter grant assertions
// ============================================================================

module nk_rtr_arb_chk #(
    parameter int N = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [        N-1:0] req_i,
    input logic [      N*N-1:0] older_i,
    input logic                 update_i,
    input logic [        N-1:0] gnt_o,
    input logic [$clog2(N)-1:0] arb_ptr_q
);

  // Each check is one property per arbiter over all its requesters, so an
  // idle arbiter costs a few comparisons per cycle. The cluster has several
  // hundred of them. The functions take every signal as an argument so that
  // they see the sampled values.
  function automatic int winner(logic [N-1:0] gnt);
    winner = 0;
    for (int a = 0; a < N; a++) if (gnt[a]) winner = a;
  endfunction

  // No requester is older than the winner, and none of equal age is nearer
  // the pointer.
  function automatic bit oldest_first(logic [N-1:0] gnt, logic [N-1:0] req, logic [N*N-1:0] older,
                                      int ptr);
    int a;
    a = winner(gnt);
    oldest_first = 1'b1;
    for (int b = 0; b < N; b++) begin
      if (b != a && req[b]) begin
        if (older[b*N+a]) oldest_first = 1'b0;
        if (!older[a*N+b] && (a + N - ptr) % N > (b + N - ptr) % N) oldest_first = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------- grant shape
  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  a_gnt_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  a_gnt_some :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> gnt_o != '0);

  // ---------------------------------------------------------------- oldest first, tie break
  a_oldest_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_o != '0 |-> oldest_first(
      gnt_o, req_i, older_i, int'(arb_ptr_q)
  ));

  // ---------------------------------------------------------------- pointer
  int winner_q;

  always_ff @(posedge clk_i) winner_q <= winner(gnt_o);

  a_pointer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_i && gnt_o != '0 |=> int'(arb_ptr_q) == (winner_q + 1) % N);

endmodule
