// ============================================================================
// nk_rtr_age.v : pairwise age comparison of arbiter requesters
// ============================================================================

module nk_rtr_age (
    age_i,
    older_o
);

  `include "nk_noc.vh"

  parameter N = 4;

  input wire [N*NK_AGE_W-1:0] age_i;
  output wire [N*N-1:0] older_o;

  // Bit a*N+b is set when requester a is strictly older than requester b
  genvar a;
  genvar b;
  generate
    for (a = 0; a < N; a = a + 1) begin : g_row
      for (b = 0; b < N; b = b + 1) begin : g_col
        if (a == b) begin : g_self
          assign older_o[a*N+b] = 1'b0;
        end else begin : g_other
          assign older_o[a*N+b] = (age_i[a*NK_AGE_W+:NK_AGE_W] > age_i[b*NK_AGE_W+:NK_AGE_W]);
        end
      end
    end
  endgenerate

endmodule
