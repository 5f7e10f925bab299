// ============================================================================
// nk_part_errlog.v : error log with round-robin reporters
// ============================================================================

module nk_part_errlog (
    clk_i,
    rst_ni,
    rep_valid_i,
    rep_ready_o,
    rep_kind_i,
    rep_op_i,
    rep_node_i,
    rep_part_i,
    rep_addr_i,
    pop_i,
    count_o,
    dropped_o,
    kind_o,
    op_o,
    node_o,
    part_o,
    addr_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  // Tiles 0 to 15, nk_axi, then this block's own hart-register reports
  localparam REPS = NK_TILES + 2;
  localparam ENTRY_W = NK_ERR_KIND_W + NK_OP_W + NK_NODE_W + NK_PART_W + NK_PADDR_W;
  localparam PTR_W = 3;
  localparam COUNT_W = 4;
  localparam DROP_W = 8;
  localparam SLOT_W = 5;

  input wire clk_i;
  input wire rst_ni;
  input wire [REPS-1:0] rep_valid_i;
  output reg [REPS-1:0] rep_ready_o;
  input wire [REPS*NK_ERR_KIND_W-1:0] rep_kind_i;
  input wire [REPS*NK_OP_W-1:0] rep_op_i;
  input wire [REPS*NK_NODE_W-1:0] rep_node_i;
  input wire [REPS*NK_PART_W-1:0] rep_part_i;
  input wire [REPS*NK_PADDR_W-1:0] rep_addr_i;
  input wire pop_i;
  output wire [COUNT_W-1:0] count_o;
  output wire [DROP_W-1:0] dropped_o;
  output wire [NK_ERR_KIND_W-1:0] kind_o;
  output wire [NK_OP_W-1:0] op_o;
  output wire [NK_NODE_W-1:0] node_o;
  output wire [NK_PART_W-1:0] part_o;
  output wire [NK_PADDR_W-1:0] addr_o;

  reg  [ENTRY_W-1:0] log_q       [0:NK_ERR_DEPTH-1];
  reg  [  PTR_W-1:0] wr_q;
  reg  [  PTR_W-1:0] rd_q;
  reg  [COUNT_W-1:0] count_q;
  reg  [ DROP_W-1:0] dropped_q;
  reg                take;
  reg  [ENTRY_W-1:0] entry;
  wire               full;
  wire               push;
  wire               pop;

  // ---------------------------------------------------------------- round robin
  // The grant is registered so ready does not depend on the reporters'
  // valid in the same cycle. A reporter holds valid until ready, so the
  // slot being served is left out of the next pick. The search starts after
  // the last slot granted, and a waiting reporter is passed over at most
  // REPS - 1 times.
  reg                gnt_valid_q;
  reg  [ SLOT_W-1:0] gnt_slot_q;
  reg  [ SLOT_W-1:0] ptr_q;
  reg                gnt_valid_d;
  reg  [ SLOT_W-1:0] gnt_slot_d;
  reg  [   REPS-1:0] cand;
  reg  [   REPS-1:0] upper;
  reg  [   REPS-1:0] pool;

  always @(*) begin : report_pick
    integer i;
    cand = rep_valid_i & ~rep_ready_o;
    for (i = 0; i < REPS; i = i + 1) begin
      upper[i] = cand[i] && (i >= ptr_q);
    end
    pool        = (|upper) ? upper : cand;
    gnt_valid_d = |pool;
    gnt_slot_d  = {SLOT_W{1'b0}};
    for (i = REPS - 1; i >= 0; i = i - 1) begin
      if (pool[i]) begin
        gnt_slot_d = i[SLOT_W-1:0];
      end
    end
  end

  always @(*) begin
    rep_ready_o = {REPS{1'b0}};
    rep_ready_o[gnt_slot_q] = gnt_valid_q;
    take = gnt_valid_q;
    entry = {
      rep_kind_i[gnt_slot_q*NK_ERR_KIND_W+:NK_ERR_KIND_W],
      rep_op_i[gnt_slot_q*NK_OP_W+:NK_OP_W],
      rep_node_i[gnt_slot_q*NK_NODE_W+:NK_NODE_W],
      rep_part_i[gnt_slot_q*NK_PART_W+:NK_PART_W],
      rep_addr_i[gnt_slot_q*NK_PADDR_W+:NK_PADDR_W]
    };
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_valid_q <= 1'b0;
      gnt_slot_q  <= {SLOT_W{1'b0}};
      ptr_q       <= {SLOT_W{1'b0}};
    end else begin
      gnt_valid_q <= gnt_valid_d;
      gnt_slot_q  <= gnt_slot_d;
      if (gnt_valid_d) begin
        ptr_q <= gnt_slot_d + 1'b1;
      end
    end
  end

  assign full = count_q == NK_ERR_DEPTH[COUNT_W-1:0];
  assign pop  = pop_i && (count_q != {COUNT_W{1'b0}});
  assign push = take && (!full || pop);

  // ---------------------------------------------------------------- log
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q      <= {PTR_W{1'b0}};
      rd_q      <= {PTR_W{1'b0}};
      count_q   <= {COUNT_W{1'b0}};
      dropped_q <= {DROP_W{1'b0}};
    end else begin
      if (push) begin
        wr_q <= wr_q + 1'b1;
      end
      if (pop) begin
        rd_q <= rd_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
      if (pop_i) begin
        dropped_q <= {DROP_W{1'b0}};
      end else if (take && !push && dropped_q != {DROP_W{1'b1}}) begin
        dropped_q <= dropped_q + 1'b1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (push) begin
      log_q[wr_q] <= entry;
    end
  end

  assign count_o = count_q;
  assign dropped_o = dropped_q;
  assign {kind_o, op_o, node_o, part_o, addr_o} = log_q[rd_q];

endmodule
