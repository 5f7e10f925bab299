// ============================================================================
// nk_ni_home.v : home ejection buffers and partition request queues
// ============================================================================

module nk_ni_home (
    clk_i,
    rst_ni,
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
    hnext_valid_o,
    hnext_op_o,
    hnext_size_o,
    hnext_addr_o,
    hnext_mask_o,
    space_i,
    reserve_o,
    reserve_self_o,
    reserve_op_o,
    reserve_size_o,
    reserve_addr_o,
    reserve_tag_o,
    reserve_node_o,
    reserve_level_o,
    reserve_flits_o,
    reserve_seg_o,
    reserve_lanes_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam EJECT_DEPTH = NK_VC_DEPTH;
  localparam EJECT_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam QUEUE_DEPTH = 2;
  localparam FLITS_W = 3;
  localparam SEG_W = 2;
  localparam SEGS = NK_BLOCK_W / NK_PAYLOAD_W;

  input wire clk_i;
  input wire rst_ni;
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
  output wire [NK_PARTS-1:0] hnext_valid_o;
  output wire [NK_PARTS*NK_OP_W-1:0] hnext_op_o;
  output wire [NK_PARTS*NK_SIZE_W-1:0] hnext_size_o;
  output wire [NK_PARTS*NK_PADDR_W-1:0] hnext_addr_o;
  output wire [NK_PARTS*NK_BLOCK_BYTES-1:0] hnext_mask_o;
  input wire [NK_PARTS-1:0] space_i;
  output wire [NK_PARTS-1:0] reserve_o;
  output wire [NK_PARTS-1:0] reserve_self_o;
  output wire [NK_PARTS*NK_OP_W-1:0] reserve_op_o;
  output wire [NK_PARTS*NK_SIZE_W-1:0] reserve_size_o;
  output wire [NK_PARTS*NK_PADDR_W-1:0] reserve_addr_o;
  output wire [NK_PARTS*NK_TAG_W-1:0] reserve_tag_o;
  output wire [NK_PARTS*NK_NODE_W-1:0] reserve_node_o;
  output wire [NK_PARTS-1:0] reserve_level_o;
  output wire [NK_PARTS*FLITS_W-1:0] reserve_flits_o;
  output wire [NK_PARTS*SEG_W-1:0] reserve_seg_o;
  output wire [NK_PARTS*NK_BLOCK_WORDS-1:0] reserve_lanes_o;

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

  // Word lanes, that is banks, whose data a response carries
  function automatic [NK_BLOCK_WORDS-1:0] data_lanes;
    input [NK_SIZE_W-1:0] size;
    input [2:0] word;
    begin
      case (size)
        NK_SZ_64: data_lanes = 8'hff;
        NK_SZ_32: data_lanes = 8'h0f << {word[2], 2'b00};
        NK_SZ_16: data_lanes = 8'h03 << {word[2:1], 1'b0};
        default:  data_lanes = 8'h01 << word;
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

  // ================================================================ ejection buffers
  wire [EJECT_W-1:0] eject_flit                 [0:1] [0:EJECT_DEPTH-1];
  reg  [        1:0] eject_wptr_q               [0:1];
  reg  [        1:0] eject_rptr_q               [0:1];
  reg  [        2:0] eject_count_q              [0:1];
  reg                sort_prio_q;

  wire               in_level = flit_i[NK_F_VC];
  wire [        1:0] eject_pop;

  genvar level;
  genvar entry;
  generate
    for (level = 0; level < 2; level = level + 1) begin : g_eject
      wire push = flit_valid_i && (in_level == level);

      // One clock gate per entry takes the place of a per-bit enable
      for (entry = 0; entry < EJECT_DEPTH; entry = entry + 1) begin : g_entry
        wire               entry_clk;
        reg  [EJECT_W-1:0] entry_q;

        nk_clk_gate u_gate (
            .clk_i(clk_i),
            .en_i (push && (eject_wptr_q[level] == entry)),
            .clk_o(entry_clk)
        );

        always @(posedge entry_clk) begin
          entry_q <= flit_i[EJECT_W-1:0];
        end

        assign eject_flit[level][entry] = entry_q;
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          eject_wptr_q[level]  <= 2'd0;
          eject_rptr_q[level]  <= 2'd0;
          eject_count_q[level] <= 3'd0;
        end else begin
          if (push) begin
            eject_wptr_q[level] <= eject_wptr_q[level] + 2'd1;
          end
          if (eject_pop[level]) begin
            eject_rptr_q[level] <= eject_rptr_q[level] + 2'd1;
          end
          eject_count_q[level] <= eject_count_q[level] + {2'd0, push} - {2'd0, eject_pop[level]};
        end
      end
    end
  endgenerate

  // ================================================================ request sort
  reg  [ NK_PARTS-1:0] open_q;
  reg                  open_slot_q   [0:NK_PARTS-1];
  reg  [NK_PART_W-1:0] body_part_q   [         0:1];
  reg  [          1:0] queue_count_q [0:NK_PARTS-1];
  reg                  queue_wptr_q  [0:NK_PARTS-1];
  reg                  queue_rptr_q  [0:NK_PARTS-1];

  wire [  EJECT_W-1:0] eject_head    [         0:1];
  wire [          1:0] eject_movable;
  wire [NK_PART_W-1:0] eject_part    [         0:1];
  wire [          1:0] eject_is_head;

  generate
    for (level = 0; level < 2; level = level + 1) begin : g_head
      wire [NK_F_TYPE_W-1:0] head_type = eject_head[level][NK_F_TYPE_LSB+:NK_F_TYPE_W];

      assign eject_head[level] = eject_flit[level][eject_rptr_q[level]];
      assign eject_is_head[level] = (head_type == NK_FT_HEAD) || (head_type == NK_FT_SINGLE);
      assign eject_part[level]    = eject_is_head[level] ?
                                    eject_head[level][NK_H_PART_LSB+:NK_PART_W] :
                                    body_part_q[level];
      assign eject_movable[level] = (eject_count_q[level] != 3'd0) &&
                                    (!eject_is_head[level] ||
                                     (!open_q[eject_part[level]] &&
                                      (queue_count_q[eject_part[level]] < QUEUE_DEPTH)));
    end
  endgenerate

  wire sort_level = (eject_movable[0] && eject_movable[1]) ? sort_prio_q : eject_movable[1];
  wire sort_go = |eject_movable;
  wire [EJECT_W-1:0] sort_flit = eject_head[sort_level];
  wire [NK_PART_W-1:0] sort_part = eject_part[sort_level];
  wire sort_head = eject_is_head[sort_level];
  wire [NK_F_TYPE_W-1:0] sort_type = sort_flit[NK_F_TYPE_LSB+:NK_F_TYPE_W];
  wire sort_tail = (sort_type == NK_FT_TAIL) || (sort_type == NK_FT_SINGLE);

  assign eject_pop      = {sort_go && sort_level, sort_go && !sort_level};
  assign credit_valid_o = sort_go;
  assign credit_level_o = sort_level;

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

  // ---------------------------------------------------------------- head flit decode
  // Everything the response will need is decoded here once per request.
  wire [NK_OP_W-1:0] head_op = sort_flit[NK_H_OP_LSB+:NK_H_OP_W];
  wire [NK_SIZE_W-1:0] head_size = sort_flit[NK_H_SIZE_LSB+:NK_H_SIZE_W];
  wire [NK_PADDR_W-1:0] head_addr = sort_flit[NK_H_ADDR_LSB+:NK_PADDR_W];
  wire [63:0] head_upper = sort_flit[NK_H_DATA_LSB+:NK_WORD_W];
  wire head_single = (sort_type == NK_FT_SINGLE);
  wire head_write = (head_op == NK_OP_WRITE);
  wire [63:0] head_base = head_single ? size_mask(head_size) : (head_upper & size_mask(head_size));
  wire [63:0] head_mask = head_base << head_addr[5:0];
  wire [SEG_W-1:0] head_seg = first_seg(head_size, head_addr[5:4]);
  wire [FLITS_W-1:0] head_flits = head_write ? 3'd1 : data_flits(head_size);
  wire [NK_BLOCK_WORDS-1:0] head_lanes = head_write ? {NK_BLOCK_WORDS{1'b0}} : data_lanes(
      head_size, head_addr[5:3]
  );

  // A single flit's word fills every lane through the same segment path as
  // the data flits of a longer packet.
  wire [NK_PAYLOAD_W-1:0] seg_data = head_single ? {head_upper, head_upper} :
                                     sort_flit[NK_PAYLOAD_W-1:0];

  // ================================================================ request queues
  reg [NK_OP_W-1:0] queue_op_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [NK_SIZE_W-1:0] queue_size_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [NK_PADDR_W-1:0] queue_addr_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [NK_TAG_W-1:0] queue_tag_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [NK_NODE_W-1:0] queue_node_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg queue_level_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [NK_BLOCK_BYTES-1:0] queue_mask_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [FLITS_W-1:0] queue_flits_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [SEG_W-1:0] queue_first_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [NK_BLOCK_WORDS-1:0] queue_lanes_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [SEG_W-1:0] queue_seg_q[0:NK_PARTS-1][0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_done_q[0:NK_PARTS-1];

  genvar part;
  genvar slot;
  genvar seg;
  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_queue
      wire write_head = sort_go && sort_head && (sort_part == part);
      wire write_body = sort_go && !sort_head && (sort_part == part);
      wire slot_w = queue_wptr_q[part];
      wire slot_b = open_slot_q[part];
      wire slot_r = queue_rptr_q[part];
      wire [NK_OP_W-1:0] op = queue_op_q[part][slot_r];
      wire ready = (queue_count_q[part] != 2'd0) && queue_done_q[part][slot_r];
      wire reserved_op = (op > NK_OP_AMOMAXU);
      wire grant = hreq_valid_o[part] && hreq_ready_i[part];
      wire self_answer = ready && reserved_op && space_i[part];
      wire pop = grant || self_answer;
      wire [NK_NODE_W-1:0] node = queue_node_q[part][slot_r];
      wire [NK_BLOCK_W-1:0] wdata[0:QUEUE_DEPTH-1];

      // Header fields
      always @(posedge clk_i) begin
        if (write_head) begin
          queue_op_q[part][slot_w] <= head_op;
          queue_size_q[part][slot_w] <= head_size;
          queue_addr_q[part][slot_w] <= head_addr;
          queue_tag_q[part][slot_w] <= sort_flit[NK_H_TAG_LSB+:NK_H_TAG_W];
          queue_node_q[part][slot_w] <= {
            sort_flit[NK_H_SRCY_LSB+:NK_NODE_Y_W], sort_flit[NK_H_SRCX_LSB+:NK_NODE_X_W]
          };
          queue_level_q[part][slot_w] <= sort_level;
          queue_mask_q[part][slot_w] <= head_mask;
          queue_flits_q[part][slot_w] <= head_flits;
          queue_first_q[part][slot_w] <= head_seg;
          queue_lanes_q[part][slot_w] <= head_lanes;
          queue_seg_q[part][slot_w] <= head_seg;
        end
        if (write_body) begin
          queue_seg_q[part][slot_b] <= queue_seg_q[part][slot_b] + 2'd1;
        end
      end

      // Write data, one 128-bit segment per data flit. Each segment is loaded
      // through its own clock gate rather than an enable on every bit.
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin : g_slot
        for (seg = 0; seg < SEGS; seg = seg + 1) begin : g_seg
          wire                    load = (write_head && head_single && (slot_w == slot)) ||
                                         (write_body && (slot_b == slot) &&
                                          (queue_seg_q[part][slot] == seg));
          wire seg_clk;
          reg [NK_PAYLOAD_W-1:0] data_q;

          nk_clk_gate u_gate (
              .clk_i(clk_i),
              .en_i (load),
              .clk_o(seg_clk)
          );

          always @(posedge seg_clk) begin
            data_q <= seg_data;
          end

          assign wdata[slot][seg*NK_PAYLOAD_W+:NK_PAYLOAD_W] = data_q;
        end
      end

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          queue_count_q[part] <= 2'd0;
          queue_wptr_q[part]  <= 1'b0;
          queue_rptr_q[part]  <= 1'b0;
          queue_done_q[part]  <= {QUEUE_DEPTH{1'b0}};
          open_q[part]        <= 1'b0;
          open_slot_q[part]   <= 1'b0;
        end else begin
          if (write_head) begin
            queue_wptr_q[part]         <= ~queue_wptr_q[part];
            queue_done_q[part][slot_w] <= head_single;
            open_q[part]               <= !head_single;
            open_slot_q[part]          <= slot_w;
          end
          if (write_body && sort_tail) begin
            queue_done_q[part][slot_b] <= 1'b1;
            open_q[part]               <= 1'b0;
          end
          if (pop) begin
            queue_rptr_q[part] <= ~queue_rptr_q[part];
          end
          queue_count_q[part] <= queue_count_q[part] + {1'b0, write_head} - {1'b0, pop};
        end
      end

      // ---------------------------------------------------------------- home port
      assign hreq_valid_o[part] = ready && !reserved_op;
      assign hreq_op_o[part*NK_OP_W+:NK_OP_W] = op;
      assign hreq_size_o[part*NK_SIZE_W+:NK_SIZE_W] = queue_size_q[part][slot_r];
      assign hreq_addr_o[part*NK_PADDR_W+:NK_PADDR_W] = queue_addr_q[part][slot_r];
      assign hreq_mask_o[part*NK_BLOCK_BYTES+:NK_BLOCK_BYTES] = queue_mask_q[part][slot_r];
      assign hreq_wdata_o[part*NK_BLOCK_W+:NK_BLOCK_W] = wdata[slot_r];
      assign hreq_hart_o[part*NK_HART_W+:NK_HART_W] = {
        node[NK_NODE_W-1-:NK_NODE_Y_W], node[1:0] - 2'd1
      };
      assign hreq_is_hart_o[part] = (node[NK_NODE_X_W-1:0] != NK_X_WEST) &&
                                    (node[NK_NODE_X_W-1:0] != NK_X_EAST);

      // ---------------------------------------------------------------- next entry
      // The entry that becomes the head after a pop, so that the home can
      // decode it while the head is being granted.
      wire slot_n = ~slot_r;
      wire [NK_OP_W-1:0] next_op = queue_op_q[part][slot_n];

      assign hnext_valid_o[part] = (queue_count_q[part] == 2'd2) && queue_done_q[part][slot_n]
                                 && (next_op <= NK_OP_AMOMAXU);
      assign hnext_op_o[part*NK_OP_W+:NK_OP_W] = next_op;
      assign hnext_size_o[part*NK_SIZE_W+:NK_SIZE_W] = queue_size_q[part][slot_n];
      assign hnext_addr_o[part*NK_PADDR_W+:NK_PADDR_W] = queue_addr_q[part][slot_n];
      assign hnext_mask_o[part*NK_BLOCK_BYTES+:NK_BLOCK_BYTES] = queue_mask_q[part][slot_n];

      // ---------------------------------------------------------------- response reservation
      assign reserve_o[part] = pop;
      assign reserve_self_o[part] = self_answer;
      assign reserve_op_o[part*NK_OP_W+:NK_OP_W] = op;
      assign reserve_size_o[part*NK_SIZE_W+:NK_SIZE_W] = queue_size_q[part][slot_r];
      assign reserve_addr_o[part*NK_PADDR_W+:NK_PADDR_W] = queue_addr_q[part][slot_r];
      assign reserve_tag_o[part*NK_TAG_W+:NK_TAG_W] = queue_tag_q[part][slot_r];
      assign reserve_node_o[part*NK_NODE_W+:NK_NODE_W] = node;
      assign reserve_level_o[part] = queue_level_q[part][slot_r];
      assign reserve_flits_o[part*FLITS_W+:FLITS_W] = queue_flits_q[part][slot_r];
      assign reserve_seg_o[part*SEG_W+:SEG_W] = queue_first_q[part][slot_r];
      assign reserve_lanes_o[part*NK_BLOCK_WORDS+:NK_BLOCK_WORDS] = queue_lanes_q[part][slot_r];
    end
  endgenerate

endmodule
