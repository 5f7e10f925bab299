// ============================================================================
// nk_part_commit_prove.sv : proof harness of the partition table commit
// ============================================================================

module nk_part_commit_prove (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        wr_valid_i,
    input logic [15:0] addr_i,
    input logic [31:0] wr_data_i,
    input logic [ 3:0] wr_strb_i,
    input logic [16:0] issue_i,
    input logic [16:0] done_i,
    input logic [16:0] held_i,
    input logic [ 3:0] axi_busy_i,
    input logic        track_i,
    input logic        track_done_i,
    input logic [ 4:0] pick_who_i,
    input logic [ 9:0] pick_offset_i,
    input logic [14:0] pick_bit_i
);

  localparam int TILES = 16;
  localparam int REQS = TILES + 1;
  localparam int LHM = TILES;
  localparam int PARTS = 4;
  localparam int CFG_W = 2250;
  localparam int PART_W = 554;
  localparam int TILE_PART_LSB = 2216;
  localparam int SAFETY_LSB = 2248;
  localparam int OUT_W = 3;

  // ---------------------------------------------------------------- reset
  logic started_q = 1'b0;
  logic settled_q = 1'b0;

  always @(posedge clk_i) begin
    started_q <= 1'b1;
    settled_q <= started_q;
  end

  always @(*) begin
    assume (rst_ni == started_q);
  end

  // ---------------------------------------------------------------- commit unit
  logic [CFG_W-1:0] cfg;
  logic [TILES-1:0] tile_hold;
  logic [TILES-1:0] icache_inv;
  logic             lhm_hold;
  logic             busy;

  nk_part_commit u_commit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .wr_valid_i  (wr_valid_i),
      .addr_i      (addr_i),
      .wr_data_i   (wr_data_i),
      .wr_strb_i   (wr_strb_i),
      .rd_hit_o    (),
      .rd_data_o   (),
      .held_i      (held_i[TILES-1:0]),
      .lhm_held_i  (held_i[LHM]),
      .axi_busy_i  (axi_busy_i),
      .busy_o      (busy),
      .cfg_o       (cfg),
      .hold_o      (tile_hold),
      .lhm_hold_o  (lhm_hold),
      .icache_inv_o(icache_inv)
  );

  wire  [ REQS-1:0] hold = {lhm_hold, tile_hold};

  // ---------------------------------------------------------------- requesters
  // Sixteen tiles and nk_lhm. Each issues accesses and completes them in any
  // order and at any time. A requester raises held only while hold is high
  // and nothing it issued is outstanding, and after raising it issues nothing
  // until hold falls. It may see hold late, so it can still issue while hold
  // is high and held is low.
  logic [OUT_W-1:0] out_q                        [REQS];
  logic [ REQS-1:0] stopped_q;

  for (genvar r = 0; r < REQS; r++) begin : g_req
    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_q[r]     <= '0;
        stopped_q[r] <= 1'b0;
      end else begin
        out_q[r]     <= out_q[r] + OUT_W'(issue_i[r]) - OUT_W'(done_i[r]);
        stopped_q[r] <= hold[r] && (stopped_q[r] || held_i[r]);
      end
    end

    always @(*) begin
      if (rst_ni) begin
        if (issue_i[r]) assume (!stopped_q[r] && !held_i[r] && out_q[r] != '1);
        if (done_i[r]) assume (out_q[r] != '0);
        if (held_i[r]) assume (hold[r] && out_q[r] == '0);
      end
    end
  end

  // ---------------------------------------------------------------- consumer view
  // Every consumer registers the bus once and checks against that copy. One
  // requester and one bit offset inside a partition block are picked by the
  // solver and kept for the run.
  logic [ 4:0] who;
  logic [ 9:0] offset;
  logic [14:0] any_bit;

  always @(posedge clk_i) begin
    who     <= started_q ? who : pick_who_i;
    offset  <= started_q ? offset : pick_offset_i;
    any_bit <= started_q ? any_bit : pick_bit_i;
  end

  always @(*) begin
    assume (who < REQS);
    assume (offset < PART_W);
    assume (any_bit < CFG_W);
  end

  logic [      1:0] part_now;
  logic [PARTS-1:0] block_bit_now;
  logic [      1:0] view_part_q;
  logic [PARTS-1:0] view_block_q;

  always @(*) begin
    part_now = (who == LHM) ? cfg[SAFETY_LSB+:2] : cfg[TILE_PART_LSB+2*who+:2];
    for (int p = 0; p < PARTS; p++) block_bit_now[p] = cfg[p*PART_W+offset];
  end

  // The copy loads in reset as well, so it holds the reset table when reset
  // ends.
  always @(posedge clk_i) begin
    view_part_q  <= part_now;
    view_block_q <= block_bit_now;
  end

  // ---------------------------------------------------------------- tracked access
  // One access of the chosen requester, from its issue to its completion
  logic             who_issue;
  logic             who_done;
  logic             who_one_left;
  logic             tracked_q;
  logic [      1:0] issue_part_q;
  logic             issue_bit_q;

  logic [OUT_W-1:0] who_count;

  always @(*) begin
    who_issue = 1'b0;
    who_done  = 1'b0;
    who_count = '0;
    for (int r = 0; r < REQS; r++) begin
      if (who == r[4:0]) begin
        who_issue = issue_i[r];
        who_done  = done_i[r];
        who_count = out_q[r];
      end
    end
    who_one_left = who_count == OUT_W'(1);
  end

  always @(*) begin
    if (rst_ni) begin
      if (track_i) assume (settled_q && who_issue && !tracked_q);
      if (track_done_i) assume (tracked_q && who_done);
      if (tracked_q && who_one_left && who_done) assume (track_done_i);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q    <= 1'b0;
      issue_part_q <= '0;
      issue_bit_q  <= 1'b0;
    end else if (track_i) begin
      tracked_q    <= 1'b1;
      issue_part_q <= view_part_q;
      issue_bit_q  <= view_block_q[view_part_q];
    end else if (track_done_i) begin
      tracked_q <= 1'b0;
    end
  end

  // Checked under the old table, completed under the old table
  always @(*) begin
    if (rst_ni && tracked_q) begin
      assert (view_part_q == issue_part_q);
      assert (view_block_q[issue_part_q] == issue_bit_q);
    end
  end

  // ---------------------------------------------------------------- release
  // The choices above are loaded in the reset cycle, so the samples taken
  // with them are valid from the second cycle after reset on. Any bus bit
  // changes only during a commit. Hold falls only once the new
  // table has reached every consumer, and a tile's hold only after its
  // instruction cache was invalidated in that commit.
  logic             bit_q;
  logic             bit_changed_q;
  logic             busy_q;
  logic [ REQS-1:0] hold_q;
  logic [TILES-1:0] inv_seen_q;

  always @(posedge clk_i) begin
    bit_q <= cfg[any_bit];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_changed_q <= 1'b0;
      busy_q        <= 1'b0;
      hold_q        <= '0;
      inv_seen_q    <= '0;
    end else begin
      bit_changed_q <= cfg[any_bit] != bit_q;
      busy_q        <= busy;
      hold_q        <= hold;
      inv_seen_q    <= busy ? (inv_seen_q | icache_inv) : '0;
    end
  end

  always @(*) begin
    if (settled_q) begin
      if (cfg[any_bit] != bit_q) assert (busy_q);
      for (int r = 0; r < REQS; r++) begin
        if (hold_q[r] && !hold[r]) assert (cfg[any_bit] == bit_q && !bit_changed_q);
      end
      for (int t = 0; t < TILES; t++) begin
        if (hold_q[t] && !hold[t]) assert (inv_seen_q[t]);
      end
    end
  end

  // ---------------------------------------------------------------- settings that always move
  // No active or shadow block holds AXI_QUOTA 0 or an enabled bucket whose
  // rate is 0, so no request of any partition waits for a later commit.
  localparam int MRATE_LSB = 480;
  localparam int MEN = 512;
  localparam int PRATE_LSB = 513;
  localparam int PEN = 545;
  localparam int QUOTA_LSB = 546;

  wire [CFG_W-1:0] shadow = u_commit.shadow_q;

  always @(*) begin
    if (rst_ni) begin
      for (int p = 0; p < PARTS; p++) begin
        assert (cfg[p*PART_W+QUOTA_LSB+:7] != '0);
        assert (!cfg[p*PART_W+MEN] || cfg[p*PART_W+MRATE_LSB+:16] != '0);
        assert (!cfg[p*PART_W+PEN] || cfg[p*PART_W+PRATE_LSB+:16] != '0);
        assert (shadow[p*PART_W+QUOTA_LSB+:7] != '0);
        assert (!shadow[p*PART_W+MEN] || shadow[p*PART_W+MRATE_LSB+:16] != '0);
        assert (!shadow[p*PART_W+PEN] || shadow[p*PART_W+PRATE_LSB+:16] != '0);
      end
    end
  end

  // ---------------------------------------------------------------- reach
  // A commit that moves the chosen bit and releases its holds, with the
  // tracked access of a requester that keeps running across the copy, and
  // one that was issued after hold rose and completed before the copy.
  logic moved_q;
  logic late_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      moved_q <= 1'b0;
      late_q  <= 1'b0;
    end else begin
      if (cfg[any_bit] != bit_q && tracked_q) moved_q <= 1'b1;
      if (track_i && hold[who]) late_q <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_ni) begin
      cover (moved_q && hold_q != '0 && hold == '0);
      cover (late_q && !tracked_q && cfg[any_bit] != bit_q);
    end
  end

  // ---------------------------------------------------------------- lemmas
  // State invariants that make the properties above inductive
  localparam logic [2:0] CM_IDLE = 3'd0;
  localparam logic [2:0] CM_HELD = 3'd1;

  wire [2:0] state = u_commit.cm_state_q;
  wire       copied = state != CM_IDLE && state != CM_HELD;

  always @(*) begin
    if (rst_ni) begin
      if (tracked_q) assert (who_count != '0);
      assert (state <= 3'd5);
      if (state == CM_IDLE) assert (hold == '0);
      if (state != CM_IDLE)
        assert (tile_hold == u_commit.cm_tiles_q && lhm_hold == u_commit.cm_lhm_q);
      if (state != CM_IDLE && u_commit.cm_mask_q[cfg[SAFETY_LSB+:2]]) assert (lhm_hold);
      for (int r = 0; r < REQS; r++) begin
        if (stopped_q[r]) assert (out_q[r] == '0 && !(tracked_q && who == r[4:0]));
        if (copied && hold[r]) assert (stopped_q[r]);
      end
      for (int t = 0; t < TILES; t++) begin
        if (state != CM_IDLE && u_commit.cm_mask_q[cfg[TILE_PART_LSB+2*t+:2]])
          assert (tile_hold[t]);
      end
    end
  end

endmodule
