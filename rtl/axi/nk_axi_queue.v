// ============================================================================
// nk_axi_queue.v : partition queues, request check and issue arbiter
// ============================================================================

module nk_axi_queue (
    clk_i,
    rst_ni,
    win_i,
    weight_i,
    room_o,
    offer_valid_i,
    offer_i,
    offer_vc_i,
    take_o,
    take_slot_o,
    body_valid_i,
    body_ready_o,
    body_slot_i,
    body_lane_i,
    body_tail_i,
    body_i,
    cam_valid_i,
    cam_valid_next_i,
    cam_hash_i,
    cam_write_i,
    pool_avail_i,
    pool_id_i,
    quota_ok_i,
    ar_ready_i,
    aw_ready_i,
    wq_ready_i,
    iss_fire_o,
    iss_axi_o,
    iss_part_o,
    iss_op_o,
    iss_size_o,
    iss_tag_o,
    iss_srcx_o,
    iss_src_o,
    iss_addr_o,
    iss_hash_o,
    iss_blocked_o,
    iss_write_o,
    iss_long_o,
    iss_fetch_o,
    iss_mask_o,
    iss_data_o,
    queued_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam ROWS = NK_MESH_DIM;
  localparam VCS = NK_VCS_PER_VNET;
  localparam SRCS = ROWS * VCS;
  localparam SRC_W = 3;
  localparam ROW_W = 2;
  localparam IDS = 64;
  localparam ID_W = 6;
  localparam SLOTS = 2;
  localparam SLOT_W = 3;
  localparam HASH_W = 12;
  localparam ENTRY_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam BLK_W = NK_PADDR_W - NK_BLOCK_LSB;
  localparam WIN_PART_W = NK_WINDOWS * NK_CFG_WIN_W;
  localparam WIN_ALL_W = NK_PARTS * WIN_PART_W;
  localparam SLOT_ALL = NK_PARTS * SLOTS;

  // ---------------------------------------------------------------- slot fields
  // A queued request is its head flit payload with the stage it came from;
  // the body flits of a write wait in that stage's ejection buffer.
  localparam S_SRC_LSB = NK_PAYLOAD_W;
  localparam S_MULTI = S_SRC_LSB + SRC_W;
  localparam S_W = S_MULTI + 1;

  input wire clk_i;
  input wire rst_ni;
  input wire [WIN_ALL_W-1:0] win_i;
  input wire [NK_PARTS*NK_WEIGHT_W-1:0] weight_i;
  output wire [NK_PARTS-1:0] room_o;
  input wire [ROWS-1:0] offer_valid_i;
  input wire [ROWS*ENTRY_W-1:0] offer_i;
  input wire [ROWS-1:0] offer_vc_i;
  output reg [ROWS-1:0] take_o;
  output reg [ROWS*SLOT_W-1:0] take_slot_o;
  input wire [ROWS-1:0] body_valid_i;
  output reg [ROWS-1:0] body_ready_o;
  input wire [ROWS*SLOT_W-1:0] body_slot_i;
  input wire [ROWS*2-1:0] body_lane_i;
  input wire [ROWS-1:0] body_tail_i;
  input wire [ROWS*NK_PAYLOAD_W-1:0] body_i;
  input wire [IDS-1:0] cam_valid_i;
  input wire [IDS-1:0] cam_valid_next_i;
  input wire [IDS*HASH_W-1:0] cam_hash_i;
  input wire [IDS-1:0] cam_write_i;
  input wire pool_avail_i;
  input wire [ID_W-1:0] pool_id_i;
  input wire [NK_PARTS-1:0] quota_ok_i;
  input wire ar_ready_i;
  input wire aw_ready_i;
  input wire wq_ready_i;
  output wire iss_fire_o;
  output wire iss_axi_o;
  output wire [NK_PART_W-1:0] iss_part_o;
  output wire [NK_OP_W-1:0] iss_op_o;
  output wire [NK_SIZE_W-1:0] iss_size_o;
  output wire [NK_TAG_W-1:0] iss_tag_o;
  output wire [NK_NODE_X_W-1:0] iss_srcx_o;
  output wire [SRC_W-1:0] iss_src_o;
  output wire [NK_PADDR_W-1:0] iss_addr_o;
  output wire [HASH_W-1:0] iss_hash_o;
  output wire iss_blocked_o;
  output wire iss_write_o;
  output wire iss_long_o;
  output wire iss_fetch_o;
  output reg [NK_BLOCK_BYTES-1:0] iss_mask_o;
  output wire [NK_BLOCK_W-1:0] iss_data_o;
  output wire [NK_PARTS-1:0] queued_o;

  // ==========================================================================
  // Queue input
  // ==========================================================================

  // Each row offers one head flit per cycle, only to a partition whose
  // queue has room. The queues take two offers per cycle in all, for two
  // different partitions, so two window checks and two burst searches serve
  // every queue. Issue drains at most one request per cycle, so the queues
  // of a backlogged cluster stay full and the issue arbiter sees every
  // partition's backlog. The first input prefers an offer to an empty queue,
  // and both choices rotate among the rows.
  localparam INPUTS = 2;

  reg  [    ROW_W-1:0] offer_ptr_q;
  reg  [    ROW_W-1:0] in_row       [0:INPUTS-1];
  reg  [   INPUTS-1:0] in_any;
  reg  [NK_PART_W-1:0] in_part      [0:INPUTS-1];
  reg  [NK_PART_W-1:0] offer_part   [  0:ROWS-1];
  reg  [     ROWS-1:0] offer_urgent;
  reg  [     ROWS-1:0] offer_cand;
  reg  [     ROWS-1:0] offer_rest;
  reg  [ NK_PARTS-1:0] offer_any;
  reg  [ NK_PARTS-1:0] push;
  wire [ NK_PARTS-1:0] room;
  wire [ NK_PARTS-1:0] empty;
  reg  [ NK_PARTS-1:0] wr_q;
  reg  [ NK_PARTS-1:0] rd_q;

  // First candidate row at or after the pointer, wrapping around
  function [ROW_W:0] rotate_pick;
    input [ROWS-1:0] cand;
    input [ROW_W-1:0] ptr;
    reg [ROWS-1:0] upper;
    reg [ROWS-1:0] pool;
    integer i;
    begin
      for (i = 0; i < ROWS; i = i + 1) begin
        upper[i] = cand[i] && (i >= ptr);
      end
      pool        = (|upper) ? upper : cand;
      rotate_pick = {|cand, {ROW_W{1'b0}}};
      for (i = ROWS - 1; i >= 0; i = i - 1) begin
        if (pool[i]) begin
          rotate_pick[ROW_W-1:0] = i[ROW_W-1:0];
        end
      end
    end
  endfunction

  always @(*) begin : row_pick
    integer i;
    offer_any = {NK_PARTS{1'b0}};
    for (i = 0; i < ROWS; i = i + 1) begin
      offer_part[i]   = offer_i[i*ENTRY_W+NK_H_PART_LSB+:NK_PART_W];
      offer_urgent[i] = offer_valid_i[i] && empty[offer_part[i]];
      if (offer_valid_i[i]) begin
        offer_any[offer_part[i]] = 1'b1;
      end
    end
    offer_cand = (|offer_urgent) ? offer_urgent : offer_valid_i;
    {in_any[0], in_row[0]} = rotate_pick(offer_cand, offer_ptr_q);
    in_part[0] = offer_part[in_row[0]];

    for (i = 0; i < ROWS; i = i + 1) begin
      offer_rest[i] = offer_valid_i[i] && !(in_any[0] && (offer_part[i] == in_part[0]));
    end
    {in_any[1], in_row[1]} = rotate_pick(offer_rest, in_row[0] + 1'b1);
    in_part[1] = offer_part[in_row[1]];

    push = {NK_PARTS{1'b0}};
    for (i = 0; i < INPUTS; i = i + 1) begin
      if (in_any[i]) begin
        push[in_part[i]] = 1'b1;
      end
    end
  end

  always @(*) begin : row_takes
    integer k;
    take_o      = {ROWS{1'b0}};
    take_slot_o = {(ROWS * SLOT_W) {1'b0}};
    for (k = 0; k < INPUTS; k = k + 1) begin
      if (in_any[k]) begin
        take_o[in_row[k]]                     = 1'b1;
        take_slot_o[in_row[k]*SLOT_W+:SLOT_W] = {in_part[k], wr_q[in_part[k]]};
      end
    end
  end

  assign room_o = room;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_ptr_q <= {ROW_W{1'b0}};
    end else if (in_any[1]) begin
      offer_ptr_q <= in_row[1] + 1'b1;
    end else if (in_any[0]) begin
      offer_ptr_q <= in_row[0] + 1'b1;
    end
  end

  // ==========================================================================
  // Request check
  // ==========================================================================

  // The request entering a queue is checked against its partition's windows
  // and compared with every burst in flight where either of the two is a
  // write. The comparison uses a 12-bit fold of the block address, so a
  // request may also wait for a burst to another block with the same fold;
  // that costs time, never order. The hold set then only shrinks as bursts
  // complete, or grows when a conflicting burst of the same block issues, so
  // the head never waits for a search.
  wire [       BLK_W-1:0] iss_block;
  wire [         IDS-1:0] iss_onehot;
  wire [NK_PAYLOAD_W-1:0] in_payload [0:INPUTS-1];
  wire [      INPUTS-1:0] in_multi;
  wire [      INPUTS-1:0] in_blocked;
  wire [      INPUTS-1:0] in_read;
  wire [       BLK_W-1:0] in_block   [0:INPUTS-1];
  reg  [         IDS-1:0] in_hold    [0:INPUTS-1];

  assign iss_onehot = {{(IDS - 1) {1'b0}}, 1'b1} << pool_id_i;

  // Block address folded to HASH_W bits, so that blocks at power-of-two
  // strides do not share a value
  function [HASH_W-1:0] fold;
    input [BLK_W-1:0] block;
    begin
      fold = block[HASH_W-1:0] ^ block[2*HASH_W-1:HASH_W] ^
             {{(3 * HASH_W - BLK_W) {1'b0}}, block[BLK_W-1:2*HASH_W]};
    end
  endfunction

  genvar g;
  genvar slot_index;
  genvar lane_index;
  generate
    for (g = 0; g < INPUTS; g = g + 1) begin : g_check
      wire [NK_PAYLOAD_W-1:0] rq_payload;
      wire [     NK_OP_W-1:0] rq_op;
      wire [   NK_SIZE_W-1:0] rq_size;
      wire [  NK_PADDR_W-1:0] rq_addr;
      wire                    rq_legal;
      wire                    rq_permitted;
      wire [      HASH_W-1:0] rq_hash;
      wire                    rq_write;

      assign rq_payload = offer_i[in_row[g]*ENTRY_W+NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W];
      assign rq_op = rq_payload[NK_H_OP_LSB+:NK_H_OP_W];
      assign rq_size = rq_payload[NK_H_SIZE_LSB+:NK_H_SIZE_W];
      assign rq_addr = rq_payload[NK_H_ADDR_LSB+:NK_PADDR_W];
      assign rq_hash = fold(rq_addr[NK_PADDR_W-1:NK_BLOCK_LSB]);
      assign rq_write = rq_op == NK_OP_WRITE;
      assign in_multi[g] = offer_i[in_row[g]*ENTRY_W+NK_F_TYPE_LSB+:NK_F_TYPE_W] == NK_FT_HEAD;

      // A request of several flits must be a write of 16 to 64 bytes.
      assign rq_legal = ((rq_op == NK_OP_READ) || (rq_op == NK_OP_FETCH) || (rq_op == NK_OP_WRITE)) &&
                     (rq_size <= NK_SZ_64) && (rq_addr >= NK_DRAM_BASE) &&
                     (!in_multi[g] || ((rq_op == NK_OP_WRITE) && (rq_size >= NK_SZ_16)));

      nk_win_check u_win (
          .cfg_part_i({
            {(NK_CFG_PART_W - WIN_PART_W) {1'b0}}, win_i[in_part[g]*WIN_PART_W+:WIN_PART_W]
          }),
          .addr_i(rq_addr),
          .op_i(rq_op),
          .permitted_o(rq_permitted)
      );

      always @(*) begin : hold_search
        integer i;
        for (i = 0; i < IDS; i = i + 1) begin
          in_hold[g][i] = cam_valid_i[i] && (rq_write || cam_write_i[i]) &&
                          (cam_hash_i[i*HASH_W+:HASH_W] == rq_hash);
        end
        if (iss_axi_o && (rq_write || iss_write_o) &&
            (rq_addr[NK_PADDR_W-1:NK_BLOCK_LSB] == iss_block)) begin
          in_hold[g] = in_hold[g] | iss_onehot;
        end
      end

      assign in_blocked[g] = !(rq_legal && rq_permitted);
      assign in_payload[g] = rq_payload;
      assign in_read[g] = !rq_write;
      assign in_block[g] = rq_addr[NK_PADDR_W-1:NK_BLOCK_LSB];
    end
  endgenerate

  // ==========================================================================
  // Partition queues
  // ==========================================================================

  wire [     S_W-1:0] slot        [0:SLOT_ALL-1];
  reg  [SLOT_ALL-1:0] valid_q;
  reg  [SLOT_ALL-1:0] blocked_q;
  reg  [     IDS-1:0] hold_q      [0:SLOT_ALL-1];
  reg  [SLOT_ALL-1:0] wait_q      [0:SLOT_ALL-1];
  reg  [SLOT_ALL-1:0] in_wait     [0:INPUTS-1];
  reg  [SLOT_ALL-1:0] slot_pop;
  reg  [SLOT_ALL-1:0] slot_write;
  wire [NK_PARTS-1:0] hd_pop;
  wire [  SLOT_W-1:0] hd_slot     [0:NK_PARTS-1];
  wire [     S_W-1:0] in_slot     [  0:INPUTS-1];
  wire [NK_PARTS-1:0] from_second;

  // The second input fills a queue only where the first does not
  generate
    for (g = 0; g < INPUTS; g = g + 1) begin : g_in_slot
      assign in_slot[g] = {in_multi[g], in_row[g], offer_vc_i[in_row[g]], in_payload[g]};
    end
    for (g = 0; g < NK_PARTS; g = g + 1) begin : g_from
      assign from_second[g] = !(in_any[0] && (in_part[0] == g));
    end
  endgenerate

  generate
    for (g = 0; g < NK_PARTS; g = g + 1) begin : g_queue
      wire [SLOT_W-1:0] wr_slot;

      assign wr_slot    = {g[NK_PART_W-1:0], wr_q[g]};
      assign hd_slot[g] = {g[NK_PART_W-1:0], rd_q[g]};
      assign room[g]    = !valid_q[wr_slot];
      assign empty[g]   = !valid_q[hd_slot[g]];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_q[g] <= 1'b0;
          rd_q[g] <= 1'b0;
        end else begin
          if (push[g]) begin
            wr_q[g] <= !wr_q[g];
          end
          if (hd_pop[g]) begin
            rd_q[g] <= !rd_q[g];
          end
        end
      end

      // Every slot loads through a clock gate of its own
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_slot
        localparam [0:0] SLOT = slot_index;
        wire           clk_slot;
        reg  [S_W-1:0] entry_q;

        nk_clk_gate u_gate (
            .clk_i(clk_i),
            .en_i (push[g] && (wr_q[g] == SLOT)),
            .clk_o(clk_slot)
        );

        always @(posedge clk_slot) begin
          entry_q <= from_second[g] ? in_slot[1] : in_slot[0];
        end

        assign slot[g*SLOTS+slot_index] = entry_q;
      end
    end
  endgenerate

  // ---------------------------------------------------------------- waiting writes
  // A read entering a queue also waits for every write to its block that is
  // already queued and not leaving in this cycle, so a stream of reads cannot
  // hold a write back. The wait turns into a hold on the write's ID in the
  // cycle the write issues.
  always @(*) begin : write_search
    integer k;
    integer i;
    for (k = 0; k < SLOT_ALL; k = k + 1) begin
      slot_pop[k]   = hd_pop[k/SLOTS] && (rd_q[k/SLOTS] == k[0]);
      slot_write[k] = slot[k][NK_H_OP_LSB+:NK_H_OP_W] == NK_OP_WRITE;
    end
    for (i = 0; i < INPUTS; i = i + 1) begin
      for (k = 0; k < SLOT_ALL; k = k + 1) begin
        in_wait[i][k] = in_read[i] && valid_q[k] && slot_write[k] && !blocked_q[k] &&
                        !slot_pop[k] && (slot[k][NK_H_ADDR_LSB+NK_BLOCK_LSB+:BLK_W] == in_block[i]);
      end
    end
  end

  // ---------------------------------------------------------------- slot flags
  always @(posedge clk_i or negedge rst_ni) begin : flag_regs
    integer k;
    if (!rst_ni) begin
      valid_q   <= {SLOT_ALL{1'b0}};
      blocked_q <= {SLOT_ALL{1'b0}};
      for (k = 0; k < SLOT_ALL; k = k + 1) begin
        hold_q[k] <= {IDS{1'b0}};
        wait_q[k] <= {SLOT_ALL{1'b0}};
      end
    end else begin
      for (k = 0; k < SLOT_ALL; k = k + 1) begin
        if (push[k/SLOTS] && wr_q[k/SLOTS] == k[0]) begin
          valid_q[k]   <= 1'b1;
          blocked_q[k] <= from_second[k/SLOTS] ? in_blocked[1] : in_blocked[0];
          hold_q[k]    <= (from_second[k/SLOTS] ? in_hold[1] : in_hold[0]) & cam_valid_next_i;
          wait_q[k]    <= from_second[k/SLOTS] ? in_wait[1] : in_wait[0];
        end else begin
          if (slot_pop[k]) begin
            valid_q[k] <= 1'b0;
          end
          wait_q[k] <= wait_q[k] & ~slot_pop;
          if (iss_axi_o && (slot_write[k] || iss_write_o) &&
              (slot[k][NK_H_ADDR_LSB+NK_BLOCK_LSB+:BLK_W] == iss_block)) begin
            hold_q[k] <= (hold_q[k] | iss_onehot) & cam_valid_next_i;
          end else begin
            hold_q[k] <= hold_q[k] & cam_valid_next_i;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- write data
  // Body flits of a write fill the 16-byte lanes of its slot as they arrive.
  // Each partition takes one body flit per cycle, in rotating order among
  // the rows that have one for it, so a slot is written from one bus.
  wire [NK_BLOCK_W-1:0] data       [0:SLOT_ALL-1];
  reg  [  SLOT_ALL-1:0] complete_q;
  reg  [     ROW_W-1:0] body_ptr_q [0:NK_PARTS-1];
  reg  [     ROW_W-1:0] body_pick  [0:NK_PARTS-1];
  reg  [  NK_PARTS-1:0] body_any;
  reg  [      ROWS-1:0] body_cand;
  reg  [      ROWS-1:0] body_upper;
  reg  [      ROWS-1:0] body_pool;

  always @(*) begin : body_select
    integer i;
    integer p;
    body_ready_o = {ROWS{1'b0}};
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      for (i = 0; i < ROWS; i = i + 1) begin
        body_cand[i]  = body_valid_i[i] && (body_slot_i[i*SLOT_W+1+:NK_PART_W] == p[NK_PART_W-1:0]);
        body_upper[i] = body_cand[i] && (i >= body_ptr_q[p]);
      end
      body_pool    = (|body_upper) ? body_upper : body_cand;
      body_any[p]  = |body_cand;
      body_pick[p] = {ROW_W{1'b0}};
      for (i = ROWS - 1; i >= 0; i = i - 1) begin
        if (body_pool[i]) begin
          body_pick[p] = i[ROW_W-1:0];
        end
      end
      if (body_any[p]) begin
        body_ready_o[body_pick[p]] = 1'b1;
      end
    end
  end

  generate
    for (g = 0; g < NK_PARTS; g = g + 1) begin : g_body
      wire                    body_slot;
      wire [             1:0] body_lane;
      wire                    body_tail;
      wire [NK_PAYLOAD_W-1:0] body_data;

      assign body_slot = body_slot_i[body_pick[g]*SLOT_W];
      assign body_lane = body_lane_i[body_pick[g]*2+:2];
      assign body_tail = body_tail_i[body_pick[g]];
      assign body_data = body_i[body_pick[g]*NK_PAYLOAD_W+:NK_PAYLOAD_W];

      // Every lane of every slot loads through a clock gate of its own
      for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin : g_data_slot
        for (
            lane_index = 0; lane_index < NK_BLOCK_W / NK_PAYLOAD_W; lane_index = lane_index + 1
        ) begin : g_lane
          localparam [0:0] SLOT = slot_index;
          localparam [1:0] LANE = lane_index;
          wire                    clk_lane;
          reg  [NK_PAYLOAD_W-1:0] lane_q;

          nk_clk_gate u_gate (
              .clk_i(clk_i),
              .en_i (body_any[g] && (body_slot == SLOT) && (body_lane == LANE)),
              .clk_o(clk_lane)
          );

          always @(posedge clk_lane) begin
            lane_q <= body_data;
          end

          assign data[g*SLOTS+slot_index][lane_index*NK_PAYLOAD_W+:NK_PAYLOAD_W] = lane_q;
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin : complete_regs
        integer s;
        if (!rst_ni) begin
          body_ptr_q[g] <= {ROW_W{1'b0}};
          for (s = 0; s < SLOTS; s = s + 1) begin
            complete_q[g*SLOTS+s] <= 1'b0;
          end
        end else begin
          if (body_any[g]) begin
            body_ptr_q[g] <= body_pick[g] + 1'b1;
          end
          for (s = 0; s < SLOTS; s = s + 1) begin
            if (push[g] && wr_q[g] == s[0]) begin
              complete_q[g*SLOTS+s] <= 1'b0;
            end else if (body_any[g] && body_tail && body_slot == s[0]) begin
              complete_q[g*SLOTS+s] <= 1'b1;
            end
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Issue arbiter
  // ==========================================================================

  // A head flit still waiting in an ejection buffer keeps its partition
  // backlogged, so a queue that runs dry for a cycle keeps its deficit.
  reg [NK_PARTS-1:0] elig;
  reg [NK_PARTS-1:0] hd_long;
  reg [     S_W-1:0] hd_entry;
  reg [NK_PARTS-1:0] backlog;

  always @(*) begin : issue_elig
    integer               p;
    reg     [NK_OP_W-1:0] op;
    reg                   multi;
    reg                   ready;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      hd_entry = slot[hd_slot[p]];
      op       = hd_entry[NK_H_OP_LSB+:NK_H_OP_W];
      multi    = hd_entry[S_MULTI];
      if (blocked_q[hd_slot[p]]) begin
        ready = !multi || complete_q[hd_slot[p]];
      end else if (op == NK_OP_WRITE) begin
        ready = aw_ready_i && wq_ready_i && (!multi || complete_q[hd_slot[p]]);
      end else begin
        ready = ar_ready_i;
      end
      elig[p] = !empty[p] && (hold_q[hd_slot[p]] == {IDS{1'b0}}) &&
                (wait_q[hd_slot[p]] == {SLOT_ALL{1'b0}}) &&
                quota_ok_i[p] && pool_avail_i && ready;
      hd_long[p] = hd_entry[NK_H_SIZE_LSB+:NK_H_SIZE_W] == NK_SZ_64;
      backlog[p] = !empty[p] || offer_any[p];
    end
  end

  nk_axi_drr u_issue_drr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .weight_i (weight_i),
      .elig_i   (elig),
      .backlog_i(backlog),
      .long_i   (hd_long),
      .fire_o   (iss_fire_o),
      .pick_o   (iss_part_o)
  );

  assign hd_pop = iss_fire_o ? ({{(NK_PARTS - 1) {1'b0}}, 1'b1} << iss_part_o) : {NK_PARTS{1'b0}};

  // ==========================================================================
  // Issued request
  // ==========================================================================

  // Decoded once here and passed on with the request
  wire [           S_W-1:0] iss_entry;
  wire                      iss_multi;
  wire [     NK_WORD_W-1:0] iss_word;
  wire [     NK_SIZE_W-1:0] size;
  wire [    NK_PADDR_W-1:0] addr;
  reg  [               7:0] word_bytes;
  reg  [NK_BLOCK_BYTES-1:0] span;

  assign iss_entry     = slot[hd_slot[iss_part_o]];
  assign size          = iss_entry[NK_H_SIZE_LSB+:NK_H_SIZE_W];
  assign addr          = iss_entry[NK_H_ADDR_LSB+:NK_PADDR_W];
  assign iss_addr_o    = addr;
  assign iss_block     = addr[NK_PADDR_W-1:NK_BLOCK_LSB];
  assign iss_hash_o    = fold(iss_block);
  assign iss_op_o      = iss_entry[NK_H_OP_LSB+:NK_H_OP_W];
  assign iss_size_o    = size;
  assign iss_tag_o     = iss_entry[NK_H_TAG_LSB+:NK_H_TAG_W];
  assign iss_srcx_o    = iss_entry[NK_H_SRCX_LSB+:NK_NODE_X_W];
  assign iss_src_o     = iss_entry[S_SRC_LSB+:SRC_W];
  assign iss_multi     = iss_entry[S_MULTI];
  assign iss_word      = iss_entry[NK_H_DATA_LSB+:NK_WORD_W];
  assign iss_data_o    = iss_multi ? data[hd_slot[iss_part_o]] : {NK_BLOCK_WORDS{iss_word}};
  assign iss_blocked_o = blocked_q[hd_slot[iss_part_o]];
  assign iss_axi_o     = iss_fire_o && !iss_blocked_o;
  assign iss_write_o   = iss_op_o == NK_OP_WRITE;
  assign iss_long_o    = size == NK_SZ_64;
  assign iss_fetch_o   = iss_op_o == NK_OP_FETCH;

  // Byte enables in block lanes. A single flit enables its word's bytes;
  // the head of a longer write carries the enables of its bytes from the
  // start address.
  always @(*) begin : byte_enables
    integer b;
    case (size)
      NK_SZ_1: word_bytes = 8'h01;
      NK_SZ_2: word_bytes = 8'h03;
      NK_SZ_4: word_bytes = 8'h0f;
      default: word_bytes = 8'hff;
    endcase
    word_bytes = word_bytes << addr[2:0];
    case (size)
      NK_SZ_16: span = {48'd0, 16'hffff};
      NK_SZ_32: span = {32'd0, 32'hffff_ffff};
      default:  span = {NK_BLOCK_BYTES{1'b1}};
    endcase
    if (iss_multi) begin
      iss_mask_o = (iss_word & span) << {addr[5:4], 4'd0};
    end else begin
      for (b = 0; b < NK_BLOCK_WORDS; b = b + 1) begin
        iss_mask_o[b*8+:8] = (addr[5:3] == b[2:0]) ? word_bytes : 8'd0;
      end
    end
  end

  assign queued_o = ~empty;

endmodule
