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

  function automatic int rank(int idx, int ptr);
    return (idx + N - ptr) % N;
  endfunction

  // ---------------------------------------------------------------- grant shape
  a_gnt_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  a_gnt_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));
  a_gnt_some :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> gnt_o != '0);

  // ---------------------------------------------------------------- oldest first, tie break
  for (genvar a = 0; a < N; a++) begin : g_winner
    for (genvar b = 0; b < N; b++) begin : g_other
      if (a != b) begin : g_pair
        a_oldest :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          gnt_o[a] && req_i[b] |-> !older_i[b*N+a]);
        a_tie_break :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          gnt_o[a] && req_i[b] && !older_i[a*N+b] |-> rank(
            a, int'(arb_ptr_q)
        ) < rank(
            b, int'(arb_ptr_q)
        ));
      end
    end

    // ---------------------------------------------------------------- pointer
    a_pointer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      update_i && gnt_o[a] |=> int'(arb_ptr_q) == (a + 1) % N);
  end

endmodule
