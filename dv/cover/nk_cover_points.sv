// ============================================================================
// nk_cover_points.sv : corner cases of the test plan as cover points
// ============================================================================
module nk_cover_points (
    input logic            clk_i,
    input longint unsigned fences_i,
    input longint unsigned commits_i,
    input longint unsigned axi_exhausted_i
);
  import nk_tb_pkg::*;

  // ---------------------------------------------------------------- counts
  // Each point is hit in every cycle whose count is higher than the one
  // before. The model's counts are read once a cycle over DPI.
  longint unsigned lrsc_q = 0;
  longint unsigned lrsc_seen_q = 0;
  longint unsigned resume_q = 0;
  longint unsigned resume_seen_q = 0;
  longint unsigned fence_seen_q = 0;
  longint unsigned commit_seen_q = 0;
  longint unsigned axi_seen_q = 0;

  always @(posedge clk_i) begin
    lrsc_seen_q   <= lrsc_q;
    lrsc_q        <= nk_dpi_cover_lrsc_races();
    resume_seen_q <= resume_q;
    resume_q      <= nk_dpi_cover_indexed_resumes();
    fence_seen_q  <= fences_i;
    commit_seen_q <= commits_i;
    axi_seen_q    <= axi_exhausted_i;
  end

  // ---------------------------------------------------------------- points
  lrsc_two_partitions :
  cover property (@(posedge clk_i) lrsc_q != lrsc_seen_q);
  indexed_store_vstart_resume :
  cover property (@(posedge clk_i) resume_q != resume_seen_q);
  lane_fence_chained_kernel :
  cover property (@(posedge clk_i) fences_i != fence_seen_q);
  commit_under_traffic :
  cover property (@(posedge clk_i) commits_i != commit_seen_q);
  axi_ids_exhausted_out_of_order :
  cover property (@(posedge clk_i) axi_exhausted_i != axi_seen_q);

endmodule

bind nk_tb_top nk_cover_points u_cover_points (
    .clk_i          (clk_i),
    .fences_i       (fences_in_kernel),
    .commits_i      (commits_under_traffic),
    .axi_exhausted_i(u_dram.exhausted_out_of_order)
);
