// ============================================================================
// nk_ni_hrsp.v : home response queues, response RAM and injection
// ============================================================================

module nk_ni_hrsp (
    clk_i,
    rst_ni,
    tile_id_i,
    weight_i,
    space_o,
    reserve_i,
    reserve_self_i,
    reserve_op_i,
    reserve_size_i,
    reserve_addr_i,
    reserve_tag_i,
    reserve_node_i,
    reserve_level_i,
    reserve_flits_i,
    reserve_seg_i,
    reserve_lanes_i,
    hrsp_valid_i,
    hrsp_status_i,
    hrsp_data_i,
    inj_valid_o,
    inj_flit_o,
    inj_vc_o,
    inj_grant_i,
    vc_credit_i,
    err_valid_o,
    err_ready_i,
    err_kind_o,
    err_op_o,
    err_node_o,
    err_part_o,
    err_addr_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam DEFICIT_W = 10;
  localparam FLITS_W = 3;
  localparam SEG_W = 2;
  localparam ROWS = 32;
  localparam ROW_W = 5;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_PARTS*NK_WEIGHT_W-1:0] weight_i;
  output wire [NK_PARTS-1:0] space_o;
  input wire [NK_PARTS-1:0] reserve_i;
  input wire [NK_PARTS-1:0] reserve_self_i;
  input wire [NK_PARTS*NK_OP_W-1:0] reserve_op_i;
  input wire [NK_PARTS*NK_SIZE_W-1:0] reserve_size_i;
  input wire [NK_PARTS*NK_PADDR_W-1:0] reserve_addr_i;
  input wire [NK_PARTS*NK_TAG_W-1:0] reserve_tag_i;
  input wire [NK_PARTS*NK_NODE_W-1:0] reserve_node_i;
  input wire [NK_PARTS-1:0] reserve_level_i;
  input wire [NK_PARTS*FLITS_W-1:0] reserve_flits_i;
  input wire [NK_PARTS*SEG_W-1:0] reserve_seg_i;
  input wire [NK_PARTS*NK_BLOCK_WORDS-1:0] reserve_lanes_i;
  input wire [NK_PARTS-1:0] hrsp_valid_i;
  input wire [NK_PARTS*NK_STATUS_W-1:0] hrsp_status_i;
  input wire [NK_PARTS*NK_BLOCK_W-1:0] hrsp_data_i;
  output wire inj_valid_o;
  output wire [NK_FLIT_W-1:0] inj_flit_o;
  output wire inj_vc_o;
  input wire inj_grant_i;
  input wire [1:0] vc_credit_i;
  output reg err_valid_o;
  input wire err_ready_i;
  output reg [NK_ERR_KIND_W-1:0] err_kind_o;
  output reg [NK_OP_W-1:0] err_op_o;
  output reg [NK_NODE_W-1:0] err_node_o;
  output reg [NK_PART_W-1:0] err_part_o;
  output reg [NK_PADDR_W-1:0] err_addr_o;

  wire    [   NK_NODE_X_W-1:0] tile_x = {1'b0, tile_id_i[1:0]} + 3'd1;
  wire    [   NK_NODE_Y_W-1:0] tile_y = tile_id_i[3:2];

  // ================================================================ response queues
  reg     [           PTR_W:0] count_q                                [0:NK_PARTS-1];
  reg     [         PTR_W-1:0] wptr_q                                 [0:NK_PARTS-1];
  reg     [         PTR_W-1:0] rptr_q                                 [0:NK_PARTS-1];
  reg     [         DEPTH-1:0] filled_q                               [0:NK_PARTS-1];
  reg     [         DEPTH-1:0] has_data_q                             [0:NK_PARTS-1];
  reg     [       NK_OP_W-1:0] op_q                                   [0:NK_PARTS-1] [0:DEPTH-1];
  reg     [     NK_SIZE_W-1:0] size_q                                 [0:NK_PARTS-1] [0:DEPTH-1];
  reg     [    NK_PADDR_W-1:0] addr_q                                 [0:NK_PARTS-1] [0:DEPTH-1];
  reg     [      NK_TAG_W-1:0] tag_q                                  [0:NK_PARTS-1] [0:DEPTH-1];
  reg     [     NK_NODE_W-1:0] node_q                                 [0:NK_PARTS-1] [0:DEPTH-1];
  reg                          level_q                                [0:NK_PARTS-1] [0:DEPTH-1];
  reg     [       FLITS_W-1:0] flits_q                                [0:NK_PARTS-1] [0:DEPTH-1];
  reg     [         SEG_W-1:0] seg_q                                  [0:NK_PARTS-1] [0:DEPTH-1];
  reg     [   NK_STATUS_W-1:0] status_q                               [0:NK_PARTS-1] [0:DEPTH-1];
  reg     [         ROW_W-1:0] row_q                                  [0:NK_PARTS-1] [0:DEPTH-1];

  // Bank pipeline shadow: entry and data lanes of each grant, two cycles
  reg     [         PTR_W-1:0] pipe_slot_q                            [0:NK_PARTS-1] [      0:1];
  reg     [NK_BLOCK_WORDS-1:0] pipe_lanes_q                           [0:NK_PARTS-1] [      0:1];

  wire    [      NK_PARTS-1:0] pop;
  wire    [      NK_PARTS-1:0] data_ok;
  wire    [         ROW_W-1:0] alloc_row;

  // ---------------------------------------------------------------- row allocation
  // Every response with data that arrives in one cycle shares one row of the
  // response RAM. Each bank serves one access per cycle and the bank is the
  // word lane, so the lanes of those responses never overlap. A row is freed
  // once every response in it has been sent.
  reg     [      NK_PARTS-1:0] sharers_q                              [    0:ROWS-1];
  wire    [          ROWS-1:0] row_free;
  reg     [         ROW_W-1:0] free_pick;
  integer                      row;

  always @(*) begin
    free_pick = {ROW_W{1'b0}};
    for (row = ROWS - 1; row >= 0; row = row - 1) begin
      if (row_free[row]) begin
        free_pick = row[ROW_W-1:0];
      end
    end
  end

  assign alloc_row = free_pick;

  genvar part;
  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_queue
      wire [PTR_W-1:0] slot_w = wptr_q[part];
      wire [PTR_W-1:0] slot_d = pipe_slot_q[part][1];
      wire [NK_STATUS_W-1:0] status = hrsp_status_i[part*NK_STATUS_W+:NK_STATUS_W];
      wire grant = reserve_i[part] && !reserve_self_i[part];

      assign space_o[part] = (count_q[part] < DEPTH);
      assign data_ok[part] = hrsp_valid_i[part] && (status == NK_ST_OK) &&
                             (pipe_lanes_q[part][1] != {NK_BLOCK_WORDS{1'b0}});

      // Entry reserved at grant, status and data two cycles later
      always @(posedge clk_i) begin
        if (reserve_i[part]) begin
          op_q[part][slot_w]    <= reserve_op_i[part*NK_OP_W+:NK_OP_W];
          size_q[part][slot_w]  <= reserve_size_i[part*NK_SIZE_W+:NK_SIZE_W];
          addr_q[part][slot_w]  <= reserve_addr_i[part*NK_PADDR_W+:NK_PADDR_W];
          tag_q[part][slot_w]   <= reserve_tag_i[part*NK_TAG_W+:NK_TAG_W];
          node_q[part][slot_w]  <= reserve_node_i[part*NK_NODE_W+:NK_NODE_W];
          level_q[part][slot_w] <= reserve_level_i[part];
          flits_q[part][slot_w] <= reserve_flits_i[part*FLITS_W+:FLITS_W];
          seg_q[part][slot_w]   <= reserve_seg_i[part*SEG_W+:SEG_W];
        end
        if (reserve_self_i[part]) begin
          status_q[part][slot_w] <= NK_ST_ACCESS;
        end
        if (hrsp_valid_i[part]) begin
          status_q[part][slot_d] <= status;
          row_q[part][slot_d]    <= alloc_row;
        end
        if (grant) begin
          pipe_slot_q[part][0]  <= slot_w;
          pipe_lanes_q[part][0] <= reserve_lanes_i[part*NK_BLOCK_WORDS+:NK_BLOCK_WORDS];
        end
        pipe_slot_q[part][1]  <= pipe_slot_q[part][0];
        pipe_lanes_q[part][1] <= pipe_lanes_q[part][0];
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q[part]    <= {(PTR_W + 1) {1'b0}};
          wptr_q[part]     <= {PTR_W{1'b0}};
          rptr_q[part]     <= {PTR_W{1'b0}};
          filled_q[part]   <= {DEPTH{1'b0}};
          has_data_q[part] <= {DEPTH{1'b0}};
        end else begin
          if (reserve_i[part]) begin
            wptr_q[part] <= wptr_q[part] + 1'b1;
          end
          if (pop[part]) begin
            rptr_q[part]                 <= rptr_q[part] + 1'b1;
            filled_q[part][rptr_q[part]] <= 1'b0;
          end
          if (reserve_self_i[part]) begin
            filled_q[part][slot_w]   <= 1'b1;
            has_data_q[part][slot_w] <= 1'b0;
          end
          if (hrsp_valid_i[part]) begin
            filled_q[part][slot_d]   <= 1'b1;
            has_data_q[part][slot_d] <= data_ok[part];
          end
          count_q[part] <= count_q[part] + {{PTR_W{1'b0}}, reserve_i[part]} -
                           {{PTR_W{1'b0}}, pop[part]};
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- response RAM
  // Lanes of one arrival cycle, each taken from the partition that owns it
  reg     [NK_BLOCK_W-1:0] arrive_data;
  wire                     ram_read;
  wire    [     ROW_W-1:0] ram_raddr;
  wire    [NK_BLOCK_W-1:0] ram_rdata;
  integer                  lane;
  integer                  owner;

  always @(*) begin
    arrive_data = {NK_BLOCK_W{1'b0}};
    for (owner = 0; owner < NK_PARTS; owner = owner + 1) begin
      for (lane = 0; lane < NK_BLOCK_WORDS; lane = lane + 1) begin
        if (data_ok[owner] && pipe_lanes_q[owner][1][lane]) begin
          arrive_data[lane*NK_WORD_W+:NK_WORD_W] = arrive_data[lane*NK_WORD_W+:NK_WORD_W] |
              hrsp_data_i[(owner*NK_BLOCK_WORDS+lane)*NK_WORD_W+:NK_WORD_W];
        end
      end
    end
  end

  nk_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(NK_BLOCK_W)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata),
      .we_i   (|data_ok),
      .waddr_i(alloc_row),
      .wdata_i(arrive_data)
  );

  // ================================================================ weighted injection
  reg signed [DEFICIT_W-1:0] deficit_q[0:NK_PARTS-1];
  reg [NK_PART_W-1:0] rr_ptr_q;
  reg send_valid_q;
  reg [NK_PART_W-1:0] send_part_q;
  reg send_ack_q;
  reg [NK_SIZE_W-1:0] send_size_q;
  reg [2:0] send_word_q;
  reg [NK_TAG_W-1:0] send_tag_q;
  reg [NK_NODE_W-1:0] send_node_q;
  reg send_level_q;
  reg [NK_STATUS_W-1:0] send_status_q;
  reg send_has_data_q;
  reg [ROW_W-1:0] send_row_q;
  reg [SEG_W-1:0] send_seg_q;
  reg [FLITS_W-1:0] send_flits_q;
  reg [FLITS_W-1:0] send_count_q;

  // err_ready_i comes from nk_part across the mesh, so it is kept out of the
  // pick and a new ACCESS response waits one cycle after each report.
  wire err_free = !err_valid_o;
  wire send_last = (send_count_q == send_flits_q - 3'd1);
  wire boundary = !send_valid_q || (inj_grant_i && send_last);

  wire [NK_PARTS-1:0] eligible;
  wire [NK_PARTS-1:0] positive;
  wire [NK_PARTS-1:0] head_access;

  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_elig
      wire [PTR_W-1:0] slot = rptr_q[part];

      assign head_access[part] = (status_q[part][slot] == NK_ST_ACCESS);
      assign eligible[part] = (count_q[part] != {(PTR_W + 1) {1'b0}}) && filled_q[part][slot] &&
                              vc_credit_i[level_q[part][slot]] && (!head_access[part] || err_free);
      assign positive[part] = (deficit_q[part] > 0);
    end
  endgenerate

  // Rotating pick among eligible partitions that hold a positive deficit. When
  // none does, every eligible partition receives its quantum and one that turns
  // positive may be picked in the same cycle, so a round costs no idle cycle.
  wire    [ NK_PARTS-1:0] want = eligible & positive;
  wire    [ NK_PARTS-1:0] topped;
  reg     [NK_PART_W-1:0] pick_want;
  reg     [NK_PART_W-1:0] pick_any;
  integer                 step;

  always @(*) begin
    pick_want = rr_ptr_q;
    pick_any  = rr_ptr_q;
    for (step = NK_PARTS - 1; step >= 0; step = step - 1) begin
      if (want[rr_ptr_q+step[NK_PART_W-1:0]]) begin
        pick_want = rr_ptr_q + step[NK_PART_W-1:0];
      end
      if (topped[rr_ptr_q+step[NK_PART_W-1:0]]) begin
        pick_any = rr_ptr_q + step[NK_PART_W-1:0];
      end
    end
  end

  wire                 refill = !(|want);
  wire [NK_PART_W-1:0] pick = refill ? pick_any : pick_want;
  wire                 start = boundary && (refill ? (|topped) : 1'b1);
  wire                 replenish = boundary && refill && (|eligible);

  assign pop = start ? (4'b0001 << pick) : 4'b0000;

  wire [    PTR_W-1:0] pick_slot = rptr_q[pick];
  wire [  FLITS_W-1:0] pick_flits = flits_q[pick][pick_slot];
  wire [DEFICIT_W-1:0] quantum                               [0:NK_PARTS-1];

  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_deficit
      wire [NK_WEIGHT_W-1:0] weight = weight_i[part*NK_WEIGHT_W+:NK_WEIGHT_W];
      wire fill = replenish && eligible[part];
      wire signed [DEFICIT_W-1:0] raised = deficit_q[part] + $signed(quantum[part]);
      wire spend = start && (pick == part);
      wire [DEFICIT_W-1:0] added = fill ? quantum[part] : {DEFICIT_W{1'b0}};
      wire [DEFICIT_W-1:0]   spent = spend ? {{(DEFICIT_W - FLITS_W) {1'b0}}, pick_flits} :
                                     {DEFICIT_W{1'b0}};

      assign topped[part] = eligible[part] && (raised > 0);
      assign quantum[part] = (weight == {NK_WEIGHT_W{1'b0}}) ? {{(DEFICIT_W - 1) {1'b0}}, 1'b1} :
                             {{(DEFICIT_W - NK_WEIGHT_W) {1'b0}}, weight};

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          deficit_q[part] <= {DEFICIT_W{1'b0}};
        end else if (fill || spend) begin
          deficit_q[part] <= deficit_q[part] + $signed(added) - $signed(spent);
        end else if (count_q[part] == {(PTR_W + 1) {1'b0}}) begin
          deficit_q[part] <= {DEFICIT_W{1'b0}};
        end
      end
    end
  endgenerate

  wire signed [DEFICIT_W-1:0] pick_left = deficit_q[pick] + $signed(
      refill ? quantum[pick] : {DEFICIT_W{1'b0}}
  ) - $signed(
      {{(DEFICIT_W - FLITS_W) {1'b0}}, pick_flits}
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_ptr_q     <= {NK_PART_W{1'b0}};
      send_valid_q <= 1'b0;
      send_count_q <= {FLITS_W{1'b0}};
      send_part_q  <= {NK_PART_W{1'b0}};
      send_flits_q <= {FLITS_W{1'b0}};
    end else begin
      if (start) begin
        rr_ptr_q     <= (pick_left > 0) ? pick : pick + 1'b1;
        send_valid_q <= 1'b1;
        send_count_q <= {FLITS_W{1'b0}};
        send_part_q  <= pick;
        send_flits_q <= pick_flits;
      end else if (boundary) begin
        send_valid_q <= 1'b0;
      end else if (inj_grant_i) begin
        send_count_q <= send_count_q + 3'd1;
      end
    end
  end

  always @(posedge clk_i) begin
    if (start) begin
      send_ack_q    <= (op_q[pick][pick_slot] == NK_OP_WRITE);
      send_size_q   <= size_q[pick][pick_slot];
      send_word_q   <= addr_q[pick][pick_slot][5:3];
      send_tag_q    <= tag_q[pick][pick_slot];
      send_node_q   <= node_q[pick][pick_slot];
      send_level_q  <= level_q[pick][pick_slot];
      send_status_q <= status_q[pick][pick_slot];
      send_has_data_q   <= has_data_q[pick][pick_slot];
      send_row_q    <= row_q[pick][pick_slot];
      send_seg_q    <= seg_q[pick][pick_slot];
    end
  end

  // ---------------------------------------------------------------- row release
  wire finish = send_valid_q && inj_grant_i && send_last && send_has_data_q;

  genvar row_id;
  generate
    for (row_id = 0; row_id < ROWS; row_id = row_id + 1) begin : g_row
      wire taken = (|data_ok) && (alloc_row == row_id);
      wire done = finish && (send_row_q == row_id);

      assign row_free[row_id] = (sharers_q[row_id] == {NK_PARTS{1'b0}});

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sharers_q[row_id] <= {NK_PARTS{1'b0}};
        end else if (taken) begin
          sharers_q[row_id] <= data_ok;
        end else if (done) begin
          sharers_q[row_id] <= sharers_q[row_id] & ~(4'b0001 << send_part_q);
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- RAM read
  // The macro output is valid only in the cycle after a read, so the row is
  // read again in every cycle that precedes a flit of the packet.
  assign ram_read  = start || (send_valid_q && !boundary);
  assign ram_raddr = start ? row_q[pick][pick_slot] : send_row_q;

  // ---------------------------------------------------------------- response flits
  wire [SEG_W-1:0] data_beat = send_seg_q + send_count_q[SEG_W-1:0] - 2'd1;
  wire [SEG_W-1:0] flit_beat = (send_count_q == {FLITS_W{1'b0}}) ? send_word_q[2:1] : data_beat;
  wire [NK_PAYLOAD_W-1:0] beat_data = ram_rdata[flit_beat*NK_PAYLOAD_W+:NK_PAYLOAD_W];
  wire [63:0] send_word = send_word_q[0] ? beat_data[127:64] : beat_data[63:0];
  wire [63:0] rsp_header;
  wire [63:0] rsp_upper = (send_flits_q == 3'd1 && send_has_data_q) ? send_word : 64'd0;
  reg [NK_F_TYPE_W-1:0] rsp_type;

  assign rsp_header = {
    44'd0,
    send_status_q,
    tile_y,
    tile_x,
    send_tag_q,
    send_part_q,
    send_size_q,
    send_ack_q ? NK_RSP_ACK : NK_RSP_DATA
  };

  always @(*) begin
    if (send_flits_q == 3'd1) begin
      rsp_type = NK_FT_SINGLE;
    end else if (send_count_q == {FLITS_W{1'b0}}) begin
      rsp_type = NK_FT_HEAD;
    end else if (send_last) begin
      rsp_type = NK_FT_TAIL;
    end else begin
      rsp_type = NK_FT_BODY;
    end
  end

  wire [NK_PAYLOAD_W-1:0] rsp_payload = (send_count_q == {FLITS_W{1'b0}}) ? {rsp_upper, rsp_header} :
                                        send_has_data_q ? beat_data : {NK_PAYLOAD_W{1'b0}};

  assign inj_valid_o = send_valid_q;
  assign inj_vc_o = send_level_q;
  assign inj_flit_o = {
    {NK_AGE_W{1'b0}}, send_node_q, send_level_q, NK_VNET_RSP, rsp_type, rsp_payload
  };

  // ================================================================ error report
  wire pick_access = head_access[pick];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_kind_o  <= {NK_ERR_KIND_W{1'b0}};
      err_op_o    <= {NK_OP_W{1'b0}};
      err_node_o  <= {NK_NODE_W{1'b0}};
      err_part_o  <= {NK_PART_W{1'b0}};
      err_addr_o  <= {NK_PADDR_W{1'b0}};
    end else if (start && pick_access) begin
      err_valid_o <= 1'b1;
      err_kind_o  <= NK_ERR_WINDOW;
      err_op_o    <= op_q[pick][pick_slot];
      err_node_o  <= node_q[pick][pick_slot];
      err_part_o  <= pick;
      err_addr_o  <= addr_q[pick][pick_slot];
    end else if (err_ready_i) begin
      err_valid_o <= 1'b0;
    end
  end

endmodule
