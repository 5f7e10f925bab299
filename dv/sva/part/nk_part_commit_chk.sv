// ============================================================================
// nk_part_commit_chk.sv : partition table release assertions
// ============================================================================

module nk_part_commit_chk (
    input logic          clk_i,
    input logic          rst_ni,
    input logic [2249:0] cfg_o,
    input logic          busy_o,
    input logic [  15:0] hold_o,
    input logic          lhm_hold_o,
    input logic [  15:0] icache_inv_o
);

  localparam int TILES = 16;
  localparam int PARTS = 4;
  localparam int PART_W = 554;
  localparam int MRATE_LSB = 480;
  localparam int MEN = 512;
  localparam int PRATE_LSB = 513;
  localparam int PEN = 545;
  localparam int QUOTA_LSB = 546;

  // ---------------------------------------------------------------- table reached every consumer
  // Consumers register the bus once, so the table must have been still for
  // two cycles when a hold falls.
  logic [  TILES:0] hold_q;
  logic             cfg_moved_q;
  logic [TILES-1:0] inv_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= '0;
      cfg_moved_q <= 1'b0;
      inv_seen_q  <= '0;
    end else begin
      hold_q      <= {lhm_hold_o, hold_o};
      cfg_moved_q <= !$stable(cfg_o);
      inv_seen_q  <= busy_o ? (inv_seen_q | icache_inv_o) : '0;
    end
  end

  wire [TILES:0] released = hold_q & ~{lhm_hold_o, hold_o};

  a_release_after_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) released != '0 |-> $stable(
      cfg_o
  ) && !cfg_moved_q)
  else $error("hold released before the new table reached the consumers");

  // ---------------------------------------------------------------- instruction caches
  a_release_after_inv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (released[TILES-1:0] & ~inv_seen_q) == '0)
  else $error("tile hold released without an instruction cache invalidate");

  // ---------------------------------------------------------------- settings that always move
  // A zero quota or an enabled bucket without refill would keep a request,
  // and with it the next commit, waiting for good.
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    a_quota_nonzero :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_o[p*PART_W+QUOTA_LSB+:7] != '0)
    else $error("partition %0d active with AXI_QUOTA 0", p);

    a_mesh_refill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cfg_o[p*PART_W+MEN] |-> cfg_o[p*PART_W+MRATE_LSB+:16] != '0)
    else $error("partition %0d active with an enabled mesh bucket of rate 0", p);

    a_port_refill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        cfg_o[p*PART_W+PEN] |-> cfg_o[p*PART_W+PRATE_LSB+:16] != '0)
    else $error("partition %0d active with an enabled tile-port bucket of rate 0", p);
  end

endmodule
