// ============================================================================
// nk_smem_arb.v : weighted bank arbitration for the tile memory
// ============================================================================

module nk_smem_arb (
    clk_i,
    rst_ni,
    own_part_i,
    weight_i,
    src_valid_i,
    src_want_i,
    src_row_i,
    src_cost_i,
    src_op_i,
    src_mask_i,
    src_wdata_i,
    src_hart_i,
    src_is_hart_i,
    bank_busy_i,
    bank_hold_i,
    bank_hold_row_i,
    grant_o,
    g_valid_o,
    g_row_o,
    g_op_o,
    g_mask_o,
    g_wdata_o,
    g_hart_o,
    g_is_hart_o,
    g_src_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  // ---------------------------------------------------------------- sources
  // Core, refill, vector local port, then one home queue per partition.
  localparam SRCS = 7;
  localparam SRC_IDX_W = 3;
  localparam SRC_HOME = 3;
  localparam LOCAL_SRCS = 4;
  localparam COST_W = 5;
  localparam CREDIT_W = 14;
  localparam DEBT_W = 8;
  localparam QUANTUM_SHIFT = 4;
  localparam [NK_SRC_W-1:0] NK_SRC_REMOTE = 2'd3;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_PART_W-1:0] own_part_i;
  input wire [NK_PARTS*NK_WEIGHT_W-1:0] weight_i;
  input wire [SRCS-1:0] src_valid_i;
  input wire [SRCS*NK_BANKS-1:0] src_want_i;
  input wire [SRCS*NK_BANKS*NK_ROW_W-1:0] src_row_i;
  input wire [SRCS*COST_W-1:0] src_cost_i;
  input wire [SRCS*NK_OP_W-1:0] src_op_i;
  input wire [SRCS*NK_BANKS*NK_WORD_BYTES-1:0] src_mask_i;
  input wire [SRCS*NK_BANKS*NK_WORD_W-1:0] src_wdata_i;
  input wire [SRCS*NK_HART_W-1:0] src_hart_i;
  input wire [SRCS-1:0] src_is_hart_i;
  input wire [NK_BANKS-1:0] bank_busy_i;
  input wire [NK_BANKS-1:0] bank_hold_i;
  input wire [NK_BANKS*NK_ROW_W-1:0] bank_hold_row_i;
  output reg [SRCS-1:0] grant_o;
  output reg [NK_BANKS-1:0] g_valid_o;
  output reg [NK_BANKS*NK_ROW_W-1:0] g_row_o;
  output reg [NK_BANKS*NK_OP_W-1:0] g_op_o;
  output reg [NK_BANKS*NK_WORD_BYTES-1:0] g_mask_o;
  output reg [NK_BANKS*NK_WORD_W-1:0] g_wdata_o;
  output reg [NK_BANKS*NK_HART_W-1:0] g_hart_o;
  output reg [NK_BANKS-1:0] g_is_hart_o;
  output reg [NK_BANKS*NK_SRC_W-1:0] g_src_o;


  // ---------------------------------------------------------------- hazards
  // A source is ready when none of its banks writes back this cycle and
  // none holds a read-modify-write of the same row in its modify stage.
  reg [SRCS-1:0] src_ok;
  reg [NK_ROW_W-1:0] row;

  always @* begin : hazard_scan
    integer src;
    integer bank;
    for (src = 0; src < SRCS; src = src + 1) begin
      src_ok[src] = 1'b1;
      for (bank = 0; bank < NK_BANKS; bank = bank + 1) begin
        row = src_row_i[(src*NK_BANKS+bank)*NK_ROW_W+:NK_ROW_W];
        if (src_want_i[src*NK_BANKS+bank]
            && (bank_busy_i[bank]
                || (bank_hold_i[bank] && (bank_hold_row_i[bank*NK_ROW_W+:NK_ROW_W] == row)))) begin
          src_ok[src] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- priority order
  // Partitions in turn from the current one; the tile's own partition
  // brings its four sources in their own rotation.
  reg [NK_PART_W-1:0] cur_q;
  reg [          1:0] loc_q;
  reg [ CREDIT_W-1:0] credit_q;
  reg [   DEBT_W-1:0] debt_q      [0:NK_PARTS-1];

  reg [SRC_IDX_W-1:0] order       [    0:SRCS-1];
  reg [NK_PART_W-1:0] order_part;
  reg [          1:0] order_local;

  always @* begin : order_build
    integer slot;
    integer step;
    integer inner;
    for (slot = 0; slot < SRCS; slot = slot + 1) begin
      order[slot] = {SRC_IDX_W{1'b0}};
    end
    order_local = loc_q;
    slot = 0;
    for (step = 0; step < NK_PARTS; step = step + 1) begin
      order_part = cur_q + step[NK_PART_W-1:0];
      if (order_part == own_part_i) begin
        for (inner = 0; inner < LOCAL_SRCS; inner = inner + 1) begin
          order_local = loc_q + inner[1:0];
          order[slot] = (order_local == 2'd3) ? (SRC_HOME[SRC_IDX_W-1:0] + {1'b0, own_part_i})
                                              : {1'b0, order_local};
          slot = slot + 1;
        end
      end else begin
        order[slot] = SRC_HOME[SRC_IDX_W-1:0] + {1'b0, order_part};
        slot = slot + 1;
      end
    end
  end

  // ---------------------------------------------------------------- greedy grant
  // While the first valid source waits for a hazard nothing else is granted.
  // Its wait then ends within two cycles, whichever source is first, because
  // no new read-modify-write can renew the hazard behind it. The banks share
  // one AMO unit, so a later AMO is passed over once an AMO is granted.
  reg [SRCS-1:0] src_amo;

  always @* begin : amo_sources
    integer src;
    for (src = 0; src < SRCS; src = src + 1) begin
      src_amo[src] = (src_op_i[src*NK_OP_W+:NK_OP_W] >= NK_OP_AMOSWAP)
                   && (src_op_i[src*NK_OP_W+:NK_OP_W] <= NK_OP_AMOMAXU);
    end
  end

  // Each slot of the order takes its source through a one-hot select.
  reg [    SRCS-1:0] slot_sel   [0:SRCS-1];
  reg [    SRCS-1:0] slot_valid;
  reg [    SRCS-1:0] slot_ok;
  reg [    SRCS-1:0] slot_amo;
  reg [NK_BANKS-1:0] slot_want  [0:SRCS-1];

  always @* begin : slot_select
    integer slot;
    integer src;
    for (slot = 0; slot < SRCS; slot = slot + 1) begin
      slot_sel[slot]   = {SRCS{1'b0}};
      slot_valid[slot] = 1'b0;
      slot_ok[slot]    = 1'b0;
      slot_amo[slot]   = 1'b0;
      slot_want[slot]  = {NK_BANKS{1'b0}};
      for (src = 0; src < SRCS; src = src + 1) begin
        if (order[slot] == src[SRC_IDX_W-1:0]) begin
          slot_sel[slot][src] = 1'b1;
          slot_valid[slot]    = src_valid_i[src];
          slot_ok[slot]       = src_ok[src];
          slot_amo[slot]      = src_amo[src];
          slot_want[slot]     = src_want_i[src*NK_BANKS+:NK_BANKS];
        end
      end
    end
  end

  // A later slot clashes with an earlier one when they share a bank or are
  // both AMOs. The clashes do not depend on any grant, so the grant chain
  // below passes one gate per slot instead of a bank vector.
  reg [SRCS-1:0] clash[0:SRCS-1];

  always @* begin : slot_clash
    integer later;
    integer earlier;
    for (later = 0; later < SRCS; later = later + 1) begin
      clash[later] = {SRCS{1'b0}};
      for (earlier = 0; earlier < later; earlier = earlier + 1) begin
        clash[later][earlier] = ((slot_want[later] & slot_want[earlier]) != {NK_BANKS{1'b0}})
                              || (slot_amo[later] && slot_amo[earlier]);
      end
    end
  end

  reg                 head_found;
  reg                 head_wait;
  reg [SRC_IDX_W-1:0] head_src;
  reg [     SRCS-1:0] slot_head;
  reg [     SRCS-1:0] slot_grant;

  always @* begin : greedy_grant
    integer slot;
    integer earlier;
    head_found = |slot_valid;
    head_wait  = 1'b0;
    head_src   = {SRC_IDX_W{1'b0}};
    for (slot = 0; slot < SRCS; slot = slot + 1) begin
      slot_head[slot] = slot_valid[slot];
      for (earlier = 0; earlier < slot; earlier = earlier + 1) begin
        if (slot_valid[earlier]) begin
          slot_head[slot] = 1'b0;
        end
      end
      if (slot_head[slot]) begin
        head_wait = !slot_ok[slot];
        head_src  = order[slot];
      end
    end
    for (slot = 0; slot < SRCS; slot = slot + 1) begin
      slot_grant[slot] = slot_valid[slot] && slot_ok[slot] && !head_wait;
      for (earlier = 0; earlier < slot; earlier = earlier + 1) begin
        if (slot_grant[earlier] && clash[slot][earlier]) begin
          slot_grant[slot] = 1'b0;
        end
      end
    end
  end

  always @* begin : source_grant
    integer slot;
    integer src;
    for (src = 0; src < SRCS; src = src + 1) begin
      grant_o[src] = 1'b0;
      for (slot = 0; slot < SRCS; slot = slot + 1) begin
        grant_o[src] = grant_o[src] || (slot_grant[slot] && slot_sel[slot][src]);
      end
    end
  end

  // ---------------------------------------------------------------- bank inputs
  always @* begin : bank_select
    integer src;
    integer bank;
    g_valid_o   = {NK_BANKS{1'b0}};
    g_row_o     = {(NK_BANKS * NK_ROW_W) {1'b0}};
    g_op_o      = {(NK_BANKS * NK_OP_W) {1'b0}};
    g_mask_o    = {(NK_BANKS * NK_WORD_BYTES) {1'b0}};
    g_wdata_o   = {(NK_BANKS * NK_WORD_W) {1'b0}};
    g_hart_o    = {(NK_BANKS * NK_HART_W) {1'b0}};
    g_is_hart_o = {NK_BANKS{1'b0}};
    g_src_o     = {(NK_BANKS * NK_SRC_W) {1'b0}};
    for (bank = 0; bank < NK_BANKS; bank = bank + 1) begin
      for (src = 0; src < SRCS; src = src + 1) begin
        if (grant_o[src] && src_want_i[src*NK_BANKS+bank]) begin
          g_valid_o[bank] = 1'b1;
          g_row_o[bank*NK_ROW_W+:NK_ROW_W] = g_row_o[bank*NK_ROW_W+:NK_ROW_W]
              | src_row_i[(src*NK_BANKS+bank)*NK_ROW_W+:NK_ROW_W];
          g_op_o[bank*NK_OP_W+:NK_OP_W] = g_op_o[bank*NK_OP_W+:NK_OP_W]
              | src_op_i[src*NK_OP_W+:NK_OP_W];
          g_mask_o[bank*NK_WORD_BYTES+:NK_WORD_BYTES] = g_mask_o[bank*NK_WORD_BYTES+:NK_WORD_BYTES]
              | src_mask_i[(src*NK_BANKS+bank)*NK_WORD_BYTES+:NK_WORD_BYTES];
          g_wdata_o[bank*NK_WORD_W+:NK_WORD_W] = g_wdata_o[bank*NK_WORD_W+:NK_WORD_W]
              | src_wdata_i[(src*NK_BANKS+bank)*NK_WORD_W+:NK_WORD_W];
          g_hart_o[bank*NK_HART_W+:NK_HART_W] = g_hart_o[bank*NK_HART_W+:NK_HART_W]
              | src_hart_i[src*NK_HART_W+:NK_HART_W];
          g_is_hart_o[bank] = g_is_hart_o[bank] | src_is_hart_i[src];
          g_src_o[bank*NK_SRC_W+:NK_SRC_W] = (src < SRC_HOME) ? src[NK_SRC_W-1:0] : NK_SRC_REMOTE;
        end
      end
    end
  end

  // ---------------------------------------------------------------- deficit round robin
  // The grants of a cycle are charged in the next cycle, from registers, to
  // keep the charge adder and the credit update off the grant path. Grants
  // made in the cycle a turn ends go to the debt of that turn's partition.
  reg [   NK_PARTS-1:0] waiting;
  reg [       SRCS-1:0] charged;
  reg [  NK_PART_W-1:0] src_part;
  reg [  NK_PART_W-1:0] next_part;
  reg [  NK_PART_W-1:0] scan_part;
  reg                   next_found;
  reg [NK_WEIGHT_W-1:0] next_weight;
  reg [       SRCS-1:0] charged_q;
  reg [SRCS*COST_W-1:0] charged_cost_q;
  reg [  NK_PART_W-1:0] charged_part_q;
  reg [   CREDIT_W-1:0] charge;

  always @* begin : drr_charge
    integer src;
    waiting = {NK_PARTS{1'b0}};
    charged = {SRCS{1'b0}};
    charge  = {CREDIT_W{1'b0}};
    for (src = 0; src < SRCS; src = src + 1) begin
      src_part = (src < SRC_HOME) ? own_part_i : src[NK_PART_W-1:0] - SRC_HOME[NK_PART_W-1:0];
      if (src_valid_i[src]) begin
        waiting[src_part] = 1'b1;
      end
      charged[src] = grant_o[src] && (src_part == cur_q);
      if (charged_q[src]) begin
        charge = charge + {{(CREDIT_W - COST_W) {1'b0}}, charged_cost_q[src*COST_W+:COST_W]};
      end
    end
  end

  // Requests that occupy no bank cycle (zero-mask writes) still pay one, so
  // a stream of them cannot keep a turn open.
  reg [SRCS*COST_W-1:0] cost_floor;

  always @* begin : cost_minimum
    integer src;
    cost_floor = src_cost_i;
    for (src = 0; src < SRCS; src = src + 1) begin
      if (src_cost_i[src*COST_W+:COST_W] == {COST_W{1'b0}}) begin
        cost_floor[src*COST_W+:COST_W] = {{(COST_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  wire stale = (charged_part_q != cur_q);
  wire [CREDIT_W-1:0] credit_left = stale ? credit_q : (credit_q - charge);
  // A turn that ends with credit left keeps it against the charge of its
  // last grants, which arrives after the turn has passed on.
  reg [COST_W-1:0] left_q;
  wire [CREDIT_W-1:0] stale_charge = charge - {{(CREDIT_W - COST_W) {1'b0}}, left_q};
  wire [DEBT_W:0] stale_sum = {1'b0, debt_q[charged_part_q]} + stale_charge[DEBT_W:0];
  wire [DEBT_W-1:0] stale_debt = (stale_sum[DEBT_W] || (stale_charge[CREDIT_W-1:DEBT_W+1] != 0)) ?
                                 {DEBT_W{1'b1}} : stale_sum[DEBT_W-1:0];
  wire [COST_W-1:0] head_cost = cost_floor[head_src*COST_W+:COST_W];
  wire head_spends = credit_left[CREDIT_W-1]
                   || (credit_left <= {{(CREDIT_W - COST_W) {1'b0}}, head_cost});
  wire [CREDIT_W-1:0] overdraw = ~credit_left + 1'b1;
  wire overdraw_cap = (overdraw[CREDIT_W-1:DEBT_W] != {(CREDIT_W - DEBT_W) {1'b0}});
  wire [  DEBT_W-1:0] debt_left = !credit_left[CREDIT_W-1] ? {DEBT_W{1'b0}} :
                                  overdraw_cap ? {DEBT_W{1'b1}} : overdraw[DEBT_W-1:0];
  // A turn ends in the cycle in which its head is granted with no more
  // credit than that grant costs, judged before the charges of the cycle, so
  // every turn grants its head at least once and never waits out a hazard
  // after its credit is gone.
  wire rotate = !waiting[cur_q] || (head_found && !head_wait && head_spends);

  always @* begin : drr_next
    integer step;
    next_part  = cur_q;
    next_found = 1'b0;
    for (step = 1; step <= NK_PARTS; step = step + 1) begin
      scan_part = cur_q + step[NK_PART_W-1:0];
      if (!next_found && waiting[scan_part]) begin
        next_part  = scan_part;
        next_found = 1'b1;
      end
    end
    next_weight = weight_i[next_part*NK_WEIGHT_W+:NK_WEIGHT_W];
    if (next_weight == {NK_WEIGHT_W{1'b0}}) begin
      next_weight = {{(NK_WEIGHT_W - 1) {1'b0}}, 1'b1};
    end
  end

  wire [CREDIT_W-1:0] quantum = {
    {(CREDIT_W - NK_WEIGHT_W - QUANTUM_SHIFT) {1'b0}}, next_weight, {QUANTUM_SHIFT{1'b0}}
  };
  wire [DEBT_W-1:0] next_debt = (next_part == cur_q) ? debt_left :
                                (stale && (next_part == charged_part_q)) ? stale_debt :
                                debt_q[next_part];

  always @(posedge clk_i or negedge rst_ni) begin : drr_state
    integer step;
    if (!rst_ni) begin
      cur_q          <= {NK_PART_W{1'b0}};
      credit_q       <= {CREDIT_W{1'b0}};
      charged_q      <= {SRCS{1'b0}};
      charged_cost_q <= {(SRCS * COST_W) {1'b0}};
      charged_part_q <= {NK_PART_W{1'b0}};
      left_q         <= {COST_W{1'b0}};
      for (step = 0; step < NK_PARTS; step = step + 1) begin
        debt_q[step] <= {DEBT_W{1'b0}};
      end
    end else begin
      charged_q <= charged;
      charged_cost_q <= cost_floor;
      charged_part_q <= cur_q;
      left_q <= (rotate && waiting[cur_q] && (next_part != cur_q) && !credit_left[CREDIT_W-1]) ?
                credit_left[COST_W-1:0] : {COST_W{1'b0}};
      if (stale) begin
        debt_q[charged_part_q] <= stale_debt;
      end
      if (rotate && next_found) begin
        debt_q[cur_q]     <= debt_left;
        debt_q[next_part] <= {DEBT_W{1'b0}};
        cur_q             <= next_part;
        credit_q          <= quantum - {{(CREDIT_W - DEBT_W) {1'b0}}, next_debt};
      end else begin
        credit_q <= credit_left;
      end
    end
  end

  // ---------------------------------------------------------------- local rotation
  reg [          1:0] local_head;
  reg                 local_found;
  reg [SRC_IDX_W-1:0] local_src;
  reg [          1:0] scan_local;

  always @* begin : local_scan
    integer inner;
    local_head  = loc_q;
    local_found = 1'b0;
    local_src   = {SRC_IDX_W{1'b0}};
    for (inner = 0; inner < LOCAL_SRCS; inner = inner + 1) begin
      scan_local = loc_q + inner[1:0];
      local_src = (scan_local == 2'd3) ? (SRC_HOME[SRC_IDX_W-1:0] + {1'b0, own_part_i})
                                       : {1'b0, scan_local};
      if (!local_found && src_valid_i[local_src]) begin
        local_found = 1'b1;
        local_head  = scan_local;
      end
    end
    local_src = (local_head == 2'd3) ? (SRC_HOME[SRC_IDX_W-1:0] + {1'b0, own_part_i})
                                     : {1'b0, local_head};
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loc_q <= 2'd0;
    end else if (local_found && grant_o[local_src]) begin
      loc_q <= local_head + 2'd1;
    end
  end

endmodule
