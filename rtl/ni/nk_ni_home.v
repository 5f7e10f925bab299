// ============================================================================
// nk_ni_home.v : home request queues, response queues and injection
// ============================================================================

module nk_ni_home (
    clk_i,
    rst_ni,
    tile_id_i,
    weight_i,
    flit_valid_i,
    flit_i,
    credit_valid_o,
    credit_level_o,
    hreq_valid_o,
    hreq_ready_i,
    hreq_op_o,
    hreq_size_o,
    hreq_addr_o,
    hreq_mask_o,
    hreq_wdata_o,
    hreq_hart_o,
    hreq_is_hart_o,
    hrsp_space_o,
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

  localparam EJECT_DEPTH = NK_VC_DEPTH;
  localparam EJECT_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam REQ_DEPTH = 2;
  localparam RSP_DEPTH = 4;
  localparam RSP_PTR_W = 2;
  localparam DEFICIT_W = 10;
  localparam FLITS_W = 3;
  localparam SEG_W = 2;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_PARTS*NK_WEIGHT_W-1:0] weight_i;
  input wire flit_valid_i;
  input wire [NK_FLIT_W-1:0] flit_i;
  output wire credit_valid_o;
  output wire credit_level_o;
  output wire [NK_PARTS-1:0] hreq_valid_o;
  input wire [NK_PARTS-1:0] hreq_ready_i;
  output wire [NK_PARTS*NK_OP_W-1:0] hreq_op_o;
  output wire [NK_PARTS*NK_SIZE_W-1:0] hreq_size_o;
  output wire [NK_PARTS*NK_PADDR_W-1:0] hreq_addr_o;
  output wire [NK_PARTS*NK_BLOCK_BYTES-1:0] hreq_mask_o;
  output wire [NK_PARTS*NK_BLOCK_W-1:0] hreq_wdata_o;
  output wire [NK_PARTS*NK_HART_W-1:0] hreq_hart_o;
  output wire [NK_PARTS-1:0] hreq_is_hart_o;
  output wire [NK_PARTS-1:0] hrsp_space_o;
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

  // ---------------------------------------------------------------- helpers
  function automatic [FLITS_W-1:0] data_flits;
    input [NK_SIZE_W-1:0] size;
    begin
      case (size)
        NK_SZ_16: data_flits = 3'd2;
        NK_SZ_32: data_flits = 3'd3;
        NK_SZ_64: data_flits = 3'd5;
        default:  data_flits = 3'd1;
      endcase
    end
  endfunction

  function automatic [SEG_W-1:0] first_seg;
    input [NK_SIZE_W-1:0] size;
    input [SEG_W-1:0] beat;
    begin
      case (size)
        NK_SZ_64: first_seg = 2'd0;
        NK_SZ_32: first_seg = {beat[1], 1'b0};
        default:  first_seg = beat;
      endcase
    end
  endfunction

  function automatic [63:0] size_mask;
    input [NK_SIZE_W-1:0] size;
    begin
      case (size)
        NK_SZ_1:  size_mask = 64'h0000_0000_0000_0001;
        NK_SZ_2:  size_mask = 64'h0000_0000_0000_0003;
        NK_SZ_4:  size_mask = 64'h0000_0000_0000_000f;
        NK_SZ_8:  size_mask = 64'h0000_0000_0000_00ff;
        NK_SZ_16: size_mask = 64'h0000_0000_0000_ffff;
        NK_SZ_32: size_mask = 64'h0000_0000_ffff_ffff;
        default:  size_mask = 64'hffff_ffff_ffff_ffff;
      endcase
    end
  endfunction

  wire [NK_NODE_X_W-1:0] tile_x = {1'b0, tile_id_i[1:0]} + 3'd1;
  wire [NK_NODE_Y_W-1:0] tile_y = tile_id_i[3:2];

  // ================================================================ request ejection
  reg  [    EJECT_W-1:0] ej_q                                   [0:1] [0:EJECT_DEPTH-1];
  reg  [            1:0] ej_wptr_q                              [0:1];
  reg  [            1:0] ej_rptr_q                              [0:1];
  reg  [            2:0] ej_count_q                             [0:1];
  reg                    sort_prio_q;

  wire                   in_level = flit_i[NK_F_VC];
  wire [            1:0] ej_pop;

  always @(posedge clk_i) begin
    if (flit_valid_i) begin
      ej_q[in_level][ej_wptr_q[in_level]] <= flit_i[EJECT_W-1:0];
    end
  end

  genvar level;
  generate
    for (level = 0; level < 2; level = level + 1) begin : g_eject
      wire push = flit_valid_i && (in_level == level);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ej_wptr_q[level]  <= 2'd0;
          ej_rptr_q[level]  <= 2'd0;
          ej_count_q[level] <= 3'd0;
        end else begin
          if (push) begin
            ej_wptr_q[level] <= ej_wptr_q[level] + 2'd1;
          end
          if (ej_pop[level]) begin
            ej_rptr_q[level] <= ej_rptr_q[level] + 2'd1;
          end
          ej_count_q[level] <= ej_count_q[level] + {2'd0, push} - {2'd0, ej_pop[level]};
        end
      end
    end
  endgenerate

  // ================================================================ request sort
  reg  [ NK_PARTS-1:0] open_q;
  reg  [          0:0] open_slot_q [0:NK_PARTS-1];
  reg  [NK_PART_W-1:0] body_part_q [         0:1];
  reg  [          1:0] rq_count_q  [0:NK_PARTS-1];
  reg                  rq_wptr_q   [0:NK_PARTS-1];
  reg                  rq_rptr_q   [0:NK_PARTS-1];

  wire [  EJECT_W-1:0] ej_head     [         0:1];
  wire [          1:0] ej_movable;
  wire [NK_PART_W-1:0] ej_part     [         0:1];
  wire [ NK_PARTS-1:0] self_answer;
  wire [          1:0] ej_is_head;

  generate
    for (level = 0; level < 2; level = level + 1) begin : g_head
      wire [NK_F_TYPE_W-1:0] head_type = ej_head[level][NK_F_TYPE_LSB+:NK_F_TYPE_W];

      assign ej_head[level] = ej_q[level][ej_rptr_q[level]];
      assign ej_is_head[level] = (head_type == NK_FT_HEAD) || (head_type == NK_FT_SINGLE);
      assign ej_part[level]    = ej_is_head[level] ? ej_head[level][NK_H_PART_LSB+:NK_PART_W] :
                                 body_part_q[level];
      assign ej_movable[level] = (ej_count_q[level] != 3'd0) &&
                                 (!ej_is_head[level] ||
                                  (!open_q[ej_part[level]] && (rq_count_q[ej_part[level]] < REQ_DEPTH)));
    end
  endgenerate

  wire sort_level = (ej_movable[0] && ej_movable[1]) ? sort_prio_q : ej_movable[1];
  wire sort_go = |ej_movable;
  wire [EJECT_W-1:0] sort_flit = ej_head[sort_level];
  wire [NK_PART_W-1:0] sort_part = ej_part[sort_level];
  wire sort_head = ej_is_head[sort_level];
  wire [NK_F_TYPE_W-1:0] sort_type = sort_flit[NK_F_TYPE_LSB+:NK_F_TYPE_W];
  wire sort_tail = (sort_type == NK_FT_TAIL) || (sort_type == NK_FT_SINGLE);

  assign ej_pop         = {sort_go && sort_level, sort_go && !sort_level};
  assign credit_valid_o = sort_go;
  assign credit_level_o = sort_level;

  // ================================================================ request queues
  reg [NK_OP_W-1:0] rq_op_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg [NK_SIZE_W-1:0] rq_size_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg [NK_PADDR_W-1:0] rq_addr_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg [NK_TAG_W-1:0] rq_tag_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg [NK_NODE_W-1:0] rq_node_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg rq_level_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg [NK_BLOCK_BYTES-1:0] rq_mask_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg [NK_BLOCK_W-1:0] rq_wdata_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg [SEG_W-1:0] rq_seg_q[0:NK_PARTS-1][0:REQ_DEPTH-1];
  reg [REQ_DEPTH-1:0] rq_done_q[0:NK_PARTS-1];

  // Head flit decode
  wire [NK_OP_W-1:0] hd_op = sort_flit[NK_H_OP_LSB+:NK_H_OP_W];
  wire [NK_SIZE_W-1:0] hd_size = sort_flit[NK_H_SIZE_LSB+:NK_H_SIZE_W];
  wire [NK_PADDR_W-1:0] hd_addr = sort_flit[NK_H_ADDR_LSB+:NK_PADDR_W];
  wire [63:0] hd_upper = sort_flit[NK_H_DATA_LSB+:NK_WORD_W];
  wire hd_single = (sort_type == NK_FT_SINGLE);
  wire [63:0] hd_base = hd_single ? size_mask(hd_size) : (hd_upper & size_mask(hd_size));
  wire [63:0] hd_mask = hd_base << hd_addr[5:0];

  genvar part;
  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_rq
      wire write_head = sort_go && sort_head && (sort_part == part);
      wire write_body = sort_go && !sort_head && (sort_part == part);
      wire grant = hreq_valid_o[part] && hreq_ready_i[part];
      wire self_ans = self_answer[part];
      wire slot_w = rq_wptr_q[part];
      wire slot_b = open_slot_q[part];

      always @(posedge clk_i) begin
        if (write_head) begin
          rq_op_q[part][slot_w] <= hd_op;
          rq_size_q[part][slot_w] <= hd_size;
          rq_addr_q[part][slot_w] <= hd_addr;
          rq_tag_q[part][slot_w] <= sort_flit[NK_H_TAG_LSB+:NK_H_TAG_W];
          rq_node_q[part][slot_w] <= {
            sort_flit[NK_H_SRCY_LSB+:NK_NODE_Y_W], sort_flit[NK_H_SRCX_LSB+:NK_NODE_X_W]
          };
          rq_level_q[part][slot_w] <= sort_level;
          rq_mask_q[part][slot_w] <= hd_mask;
          rq_seg_q[part][slot_w] <= first_seg(hd_size, hd_addr[5:4]);
          if (hd_single) begin
            rq_wdata_q[part][slot_w] <= {NK_BLOCK_WORDS{hd_upper}};
          end
        end
        if (write_body) begin
          rq_wdata_q[part][slot_b][rq_seg_q[part][slot_b]*NK_PAYLOAD_W+:NK_PAYLOAD_W] <=
              sort_flit[NK_PAYLOAD_W-1:0];
          rq_seg_q[part][slot_b] <= rq_seg_q[part][slot_b] + 2'd1;
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rq_count_q[part]  <= 2'd0;
          rq_wptr_q[part]   <= 1'b0;
          rq_rptr_q[part]   <= 1'b0;
          rq_done_q[part]   <= {REQ_DEPTH{1'b0}};
          open_q[part]      <= 1'b0;
          open_slot_q[part] <= 1'b0;
        end else begin
          if (write_head) begin
            rq_wptr_q[part]         <= ~rq_wptr_q[part];
            rq_done_q[part][slot_w] <= hd_single;
            open_q[part]            <= !hd_single;
            open_slot_q[part]       <= slot_w;
          end
          if (write_body && sort_tail) begin
            rq_done_q[part][slot_b] <= 1'b1;
            open_q[part]            <= 1'b0;
          end
          if (grant || self_ans) begin
            rq_rptr_q[part] <= ~rq_rptr_q[part];
          end
          rq_count_q[part] <= rq_count_q[part] + {1'b0, write_head} - {1'b0, grant || self_ans};
        end
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sort_prio_q    <= 1'b0;
      body_part_q[0] <= {NK_PART_W{1'b0}};
      body_part_q[1] <= {NK_PART_W{1'b0}};
    end else if (sort_go) begin
      sort_prio_q <= !sort_level;
      if (sort_head) begin
        body_part_q[sort_level] <= sort_part;
      end
    end
  end

  // ================================================================ response queues
  reg  [    RSP_PTR_W:0] rs_count_q [0:NK_PARTS-1];
  reg  [  RSP_PTR_W-1:0] rs_wptr_q  [0:NK_PARTS-1];
  reg  [  RSP_PTR_W-1:0] rs_rptr_q  [0:NK_PARTS-1];
  reg  [  RSP_DEPTH-1:0] rs_ready_q [0:NK_PARTS-1];
  reg  [    NK_OP_W-1:0] rs_op_q    [0:NK_PARTS-1] [0:RSP_DEPTH-1];
  reg  [  NK_SIZE_W-1:0] rs_size_q  [0:NK_PARTS-1] [0:RSP_DEPTH-1];
  reg  [ NK_PADDR_W-1:0] rs_addr_q  [0:NK_PARTS-1] [0:RSP_DEPTH-1];
  reg  [   NK_TAG_W-1:0] rs_tag_q   [0:NK_PARTS-1] [0:RSP_DEPTH-1];
  reg  [  NK_NODE_W-1:0] rs_node_q  [0:NK_PARTS-1] [0:RSP_DEPTH-1];
  reg                    rs_level_q [0:NK_PARTS-1] [0:RSP_DEPTH-1];
  reg  [NK_STATUS_W-1:0] rs_stat_q  [0:NK_PARTS-1] [0:RSP_DEPTH-1];
  reg  [ NK_BLOCK_W-1:0] rs_data_q  [0:NK_PARTS-1] [0:RSP_DEPTH-1];
  reg  [  RSP_PTR_W-1:0] pipe_slot_q[0:NK_PARTS-1] [          0:1];

  wire [   NK_PARTS-1:0] rs_pop;

  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_rs
      wire                 rq_slot = rq_rptr_q[part];
      wire [  NK_OP_W-1:0] rq_op = rq_op_q[part][rq_slot];
      wire                 rq_head = (rq_count_q[part] != 2'd0) && rq_done_q[part][rq_slot];
      wire                 reserved = (rq_op > NK_OP_AMOMAXU);
      wire                 space = (rs_count_q[part] < RSP_DEPTH);
      wire                 grant = hreq_valid_o[part] && hreq_ready_i[part];
      wire                 self_ans = rq_head && reserved && space;
      wire                 reserve = grant || self_ans;
      wire [RSP_PTR_W-1:0] slot_w = rs_wptr_q[part];
      wire [RSP_PTR_W-1:0] slot_d = pipe_slot_q[part][1];
      wire [NK_NODE_W-1:0] node = rq_node_q[part][rq_slot];

      assign self_answer[part] = self_ans;

      // Home port
      assign hreq_valid_o[part] = rq_head && !reserved;
      assign hreq_op_o[part*NK_OP_W+:NK_OP_W] = rq_op;
      assign hreq_size_o[part*NK_SIZE_W+:NK_SIZE_W] = rq_size_q[part][rq_slot];
      assign hreq_addr_o[part*NK_PADDR_W+:NK_PADDR_W] = rq_addr_q[part][rq_slot];
      assign hreq_mask_o[part*NK_BLOCK_BYTES+:NK_BLOCK_BYTES] = rq_mask_q[part][rq_slot];
      assign hreq_wdata_o[part*NK_BLOCK_W+:NK_BLOCK_W] = rq_wdata_q[part][rq_slot];
      assign hreq_hart_o[part*NK_HART_W+:NK_HART_W] = {
        node[NK_NODE_W-1-:NK_NODE_Y_W], node[1:0] - 2'd1
      };
      assign hreq_is_hart_o[part] = (node[NK_NODE_X_W-1:0] != NK_X_WEST) &&
                                    (node[NK_NODE_X_W-1:0] != NK_X_EAST);
      assign hrsp_space_o[part] = space;

      // Slot reservation at grant, data two cycles later
      always @(posedge clk_i) begin
        if (reserve) begin
          rs_op_q[part][slot_w]    <= rq_op;
          rs_size_q[part][slot_w]  <= rq_size_q[part][rq_slot];
          rs_addr_q[part][slot_w]  <= rq_addr_q[part][rq_slot];
          rs_tag_q[part][slot_w]   <= rq_tag_q[part][rq_slot];
          rs_node_q[part][slot_w]  <= node;
          rs_level_q[part][slot_w] <= rq_level_q[part][rq_slot];
        end
        if (self_ans) begin
          rs_stat_q[part][slot_w] <= NK_ST_ACCESS;
          rs_data_q[part][slot_w] <= {NK_BLOCK_W{1'b0}};
        end
        if (hrsp_valid_i[part]) begin
          rs_stat_q[part][slot_d] <= hrsp_status_i[part*NK_STATUS_W+:NK_STATUS_W];
          rs_data_q[part][slot_d] <= hrsp_data_i[part*NK_BLOCK_W+:NK_BLOCK_W];
        end
        if (grant) begin
          pipe_slot_q[part][0] <= slot_w;
        end
        pipe_slot_q[part][1] <= pipe_slot_q[part][0];
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          rs_count_q[part] <= {(RSP_PTR_W + 1) {1'b0}};
          rs_wptr_q[part]  <= {RSP_PTR_W{1'b0}};
          rs_rptr_q[part]  <= {RSP_PTR_W{1'b0}};
          rs_ready_q[part] <= {RSP_DEPTH{1'b0}};
        end else begin
          if (reserve) begin
            rs_wptr_q[part] <= rs_wptr_q[part] + 1'b1;
          end
          if (rs_pop[part]) begin
            rs_rptr_q[part]                   <= rs_rptr_q[part] + 1'b1;
            rs_ready_q[part][rs_rptr_q[part]] <= 1'b0;
          end
          if (self_ans) begin
            rs_ready_q[part][slot_w] <= 1'b1;
          end
          if (hrsp_valid_i[part]) begin
            rs_ready_q[part][slot_d] <= 1'b1;
          end
          rs_count_q[part] <= rs_count_q[part] + {{RSP_PTR_W{1'b0}}, reserve} -
                              {{RSP_PTR_W{1'b0}}, rs_pop[part]};
        end
      end
    end
  endgenerate

  // ================================================================ weighted injection
  reg signed [DEFICIT_W-1:0] deficit_q[0:NK_PARTS-1];
  reg [NK_PART_W-1:0] rr_ptr_q;
  reg send_valid_q;
  reg [NK_PART_W-1:0] send_part_q;
  reg [NK_OP_W-1:0] send_op_q;
  reg [NK_SIZE_W-1:0] send_size_q;
  reg [2:0] send_word_q;
  reg [NK_TAG_W-1:0] send_tag_q;
  reg [NK_NODE_W-1:0] send_node_q;
  reg send_level_q;
  reg [NK_STATUS_W-1:0] send_stat_q;
  reg [NK_BLOCK_W-1:0] send_data_q;
  reg [FLITS_W-1:0] send_flits_q;
  reg [FLITS_W-1:0] send_count_q;

  // err_ready_i comes from nk_part across the mesh, so it is kept out of the
  // pick and a new ACCESS response waits one cycle after each report.
  wire err_free = !err_valid_o;
  wire send_last = (send_count_q == send_flits_q - 3'd1);
  wire boundary = !send_valid_q || (inj_grant_i && send_last);

  wire [NK_PARTS-1:0] eligible;
  wire [NK_PARTS-1:0] positive;
  wire [FLITS_W-1:0] head_flits[0:NK_PARTS-1];

  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_elig
      wire [RSP_PTR_W-1:0] slot = rs_rptr_q[part];
      wire                 access = (rs_stat_q[part][slot] == NK_ST_ACCESS);

      assign head_flits[part] = (rs_op_q[part][slot] == NK_OP_WRITE) ? 3'd1 : data_flits(
          rs_size_q[part][slot]
      );
      assign eligible[part]   = (rs_count_q[part] != {(RSP_PTR_W + 1) {1'b0}}) &&
                                rs_ready_q[part][slot] && vc_credit_i[rs_level_q[part][slot]] &&
                                (!access || err_free);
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

  assign rs_pop = start ? (4'b0001 << pick) : 4'b0000;

  wire [RSP_PTR_W-1:0] pick_slot = rs_rptr_q[pick];
  wire [FLITS_W-1:0] pick_flits = head_flits[pick];
  wire [DEFICIT_W-1:0] quantum[0:NK_PARTS-1];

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
        end else if (rs_count_q[part] == {(RSP_PTR_W + 1) {1'b0}}) begin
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
      send_op_q    <= rs_op_q[pick][pick_slot];
      send_size_q  <= rs_size_q[pick][pick_slot];
      send_word_q  <= rs_addr_q[pick][pick_slot][5:3];
      send_tag_q   <= rs_tag_q[pick][pick_slot];
      send_node_q  <= rs_node_q[pick][pick_slot];
      send_level_q <= rs_level_q[pick][pick_slot];
      send_stat_q  <= rs_stat_q[pick][pick_slot];
      send_data_q  <= rs_data_q[pick][pick_slot];
    end
  end

  // ---------------------------------------------------------------- response flits
  wire [SEG_W-1:0] send_seg = first_seg(
      send_size_q, send_word_q[2:1]
  ) + send_count_q[SEG_W-1:0] - 2'd1;
  wire send_ack = (send_op_q == NK_OP_WRITE);
  wire [63:0] send_word = send_data_q[send_word_q*NK_WORD_W+:NK_WORD_W];
  wire [63:0] rsp_header;
  wire [63:0] rsp_upper = (send_flits_q == 3'd1 && !send_ack) ? send_word : 64'd0;
  reg [NK_F_TYPE_W-1:0] rsp_type;

  assign rsp_header = {
    44'd0,
    send_stat_q,
    tile_y,
    tile_x,
    send_tag_q,
    send_part_q,
    send_size_q,
    send_ack ? NK_RSP_ACK : NK_RSP_DATA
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
                                        send_data_q[send_seg*NK_PAYLOAD_W+:NK_PAYLOAD_W];

  assign inj_valid_o = send_valid_q;
  assign inj_vc_o = send_level_q;
  assign inj_flit_o = {
    {NK_AGE_W{1'b0}}, send_node_q, send_level_q, NK_VNET_RSP, rsp_type, rsp_payload
  };

  // ================================================================ error report
  wire pick_access = (rs_stat_q[pick][pick_slot] == NK_ST_ACCESS);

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
      err_op_o    <= rs_op_q[pick][pick_slot];
      err_node_o  <= rs_node_q[pick][pick_slot];
      err_part_o  <= pick;
      err_addr_o  <= rs_addr_q[pick][pick_slot];
    end else if (err_ready_i) begin
      err_valid_o <= 1'b0;
    end
  end

endmodule
