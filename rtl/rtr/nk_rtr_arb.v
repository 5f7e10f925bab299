// ============================================================================
// nk_rtr_arb.v : oldest-first arbiter with rotating tie break
// ============================================================================

module nk_rtr_arb (
    clk_i,
    rst_ni,
    req_i,
    older_i,
    update_i,
    gnt_o
);

  `include "nk_noc.vh"

  parameter N = 4;

  localparam PTR_W = (N > 1) ? $clog2(N) : 1;
  localparam [PTR_W:0] N_EXT = N;

  input wire clk_i;
  input wire rst_ni;
  input wire [N-1:0] req_i;
  input wire [N*N-1:0] older_i;
  input wire update_i;
  output wire [N-1:0] gnt_o;

  reg [PTR_W-1:0] arb_ptr_q;
  reg [PTR_W-1:0] arb_ptr_d;

  function [PTR_W-1:0] rank_of;
    input [PTR_W:0] idx;
    input [PTR_W-1:0] ptr;
    reg [PTR_W:0] offset;
    begin
      offset = idx + N_EXT - {1'b0, ptr};
      if (offset >= N_EXT) begin
        offset = offset - N_EXT;
      end
      rank_of = offset[PTR_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------- pairwise compare
  // The age comparisons come from nk_rtr_age, shared by every arbiter that
  // sees the same requesters. Rank is the distance from the pointer, so the
  // requester at the pointer wins a tie. Ranks depend only on the pointer flop
  // and settle early.
  genvar a;
  genvar b;
  generate
    for (a = 0; a < N; a = a + 1) begin : g_row
      localparam [PTR_W:0] A_IDX = a;
      wire [PTR_W-1:0] rank_a = rank_of(A_IDX, arb_ptr_q);
      wire [    N-1:0] beats;

      for (b = 0; b < N; b = b + 1) begin : g_col
        if (a == b) begin : g_self
          assign beats[b] = 1'b1;
        end else begin : g_other
          localparam [PTR_W:0] B_IDX = b;
          wire [PTR_W-1:0] rank_b = rank_of(B_IDX, arb_ptr_q);

          assign beats[b] = !req_i[b] || older_i[a*N+b] || (!older_i[b*N+a] && (rank_a < rank_b));
        end
      end

      assign gnt_o[a] = req_i[a] && (&beats);
    end
  endgenerate

  // ---------------------------------------------------------------- pointer
  integer k;
  always @(*) begin
    arb_ptr_d = arb_ptr_q;
    for (k = 0; k < N; k = k + 1) begin
      if (gnt_o[k]) begin
        arb_ptr_d = (k == N - 1) ? {PTR_W{1'b0}} : k[PTR_W-1:0] + 1'b1;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arb_ptr_q <= {PTR_W{1'b0}};
    end else if (update_i) begin
      arb_ptr_q <= arb_ptr_d;
    end
  end

endmodule
