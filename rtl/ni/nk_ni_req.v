// ============================================================================
// nk_ni_req.v : request packetizer, regulator and injection
// ============================================================================

module nk_ni_req (
    clk_i,
    rst_ni,
    tile_id_i,
    part_i,
    vc_i,
    mesh_rate_i,
    mesh_burst_i,
    mesh_en_i,
    tpreq_valid_i,
    tpreq_ready_o,
    tpreq_op_i,
    tpreq_size_i,
    tpreq_addr_i,
    tpreq_mask_i,
    tpreq_wdata_i,
    alloc_ready_i,
    alloc_tag_i,
    alloc_valid_o,
    inj_valid_o,
    inj_flit_o,
    inj_vc_o,
    inj_grant_i
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam QUEUE_DEPTH = 2;
  localparam BUCKET_W = NK_BURST_W + NK_RATE_FRAC + 1;
  localparam COST_W = 4;
  localparam FLITS_W = 3;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_PART_W-1:0] part_i;
  input wire vc_i;
  input wire [NK_PARTS*NK_RATE_W-1:0] mesh_rate_i;
  input wire [NK_PARTS*NK_BURST_W-1:0] mesh_burst_i;
  input wire [NK_PARTS-1:0] mesh_en_i;
  input wire tpreq_valid_i;
  output wire tpreq_ready_o;
  input wire [NK_OP_W-1:0] tpreq_op_i;
  input wire [NK_SIZE_W-1:0] tpreq_size_i;
  input wire [NK_PADDR_W-1:0] tpreq_addr_i;
  input wire [NK_BLOCK_BYTES-1:0] tpreq_mask_i;
  input wire [NK_BLOCK_W-1:0] tpreq_wdata_i;
  input wire alloc_ready_i;
  input wire [NK_TAG_W-1:0] alloc_tag_i;
  output wire alloc_valid_o;
  output wire inj_valid_o;
  output wire [NK_FLIT_W-1:0] inj_flit_o;
  output wire inj_vc_o;
  input wire inj_grant_i;

  // ---------------------------------------------------------------- packet lengths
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

  function automatic [FLITS_W-1:0] req_flits;
    input [NK_OP_W-1:0] op;
    input [NK_SIZE_W-1:0] size;
    begin
      req_flits = (op == NK_OP_WRITE) ? data_flits(size) : 3'd1;
    end
  endfunction

  // One of the request and the response is a single flit, so a request
  // costs its data flits plus one, whatever its operation.
  function automatic [COST_W-1:0] cost_of;
    input [NK_SIZE_W-1:0] size;
    begin
      cost_of = {1'b0, data_flits(size)} + 4'd1;
    end
  endfunction

  // ---------------------------------------------------------------- destination
  wire [NK_NODE_X_W-1:0] tile_x = {1'b0, tile_id_i[1:0]} + 3'd1;
  wire [NK_NODE_Y_W-1:0] tile_y = tile_id_i[3:2];

  wire is_smem = (tpreq_addr_i[NK_PADDR_W-1:NK_SMEM_SIZE_LOG] ==
                  NK_SMEM_BASE[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]);
  wire is_ctrl = (tpreq_addr_i[NK_PADDR_W-1:NK_CTRL_SIZE_LOG] ==
                  NK_CTRL_BASE[NK_PADDR_W-1:NK_CTRL_SIZE_LOG]);
  wire [NK_TILE_ID_W-1:0] home_tile = tpreq_addr_i[NK_TILE_MEM_LOG+:NK_TILE_ID_W];

  reg [NK_NODE_X_W-1:0] dst_x;
  reg [NK_NODE_Y_W-1:0] dst_y;

  always @(*) begin
    if (is_smem) begin
      dst_x = {1'b0, home_tile[1:0]} + 3'd1;
      dst_y = home_tile[3:2];
    end else if (is_ctrl) begin
      dst_x = NK_X_EAST;
      dst_y = NK_Y_PART;
    end else begin
      dst_x = NK_X_WEST;
      dst_y = tile_y;
    end
  end

  // ---------------------------------------------------------------- issue queue
  localparam ENTRY_W = NK_OP_W + NK_SIZE_W + NK_PADDR_W + NK_BLOCK_BYTES + NK_BLOCK_W + NK_TAG_W +
                       NK_NODE_X_W + NK_NODE_Y_W + FLITS_W + COST_W;

  wire [ENTRY_W-1:0] issue_entry                                 [0:QUEUE_DEPTH-1];
  reg                issue_wptr_q;
  reg                issue_rptr_q;
  reg  [        1:0] issue_count_q;
  reg                live_q;

  wire               issue_full = (issue_count_q == QUEUE_DEPTH);
  wire               issue_empty = (issue_count_q == 2'd0);
  wire               push = tpreq_valid_i && tpreq_ready_o;
  wire               pop;

  // Ready is held low in reset and in the first cycle after it.
  assign tpreq_ready_o = live_q && alloc_ready_i && !issue_full;
  assign alloc_valid_o = push;

  // Entries are loaded through a clock gate each rather than an enable on
  // every bit.
  wire [ENTRY_W-1:0] push_entry = {
    tpreq_op_i,
    tpreq_size_i,
    tpreq_addr_i,
    tpreq_mask_i,
    tpreq_wdata_i,
    alloc_tag_i,
    dst_x,
    dst_y,
    req_flits(tpreq_op_i, tpreq_size_i),
    cost_of(tpreq_size_i)
  };

  genvar entry;
  generate
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin : g_entry
      wire               entry_clk;
      reg  [ENTRY_W-1:0] entry_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (push && (issue_wptr_q == entry)),
          .clk_o(entry_clk)
      );

      always @(posedge entry_clk) begin
        entry_q <= push_entry;
      end

      assign issue_entry[entry] = entry_q;
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_wptr_q  <= 1'b0;
      issue_rptr_q  <= 1'b0;
      issue_count_q <= 2'd0;
      live_q    <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (push) begin
        issue_wptr_q <= ~issue_wptr_q;
      end
      if (pop) begin
        issue_rptr_q <= ~issue_rptr_q;
      end
      issue_count_q <= issue_count_q + {1'b0, push} - {1'b0, pop};
    end
  end

  // ---------------------------------------------------------------- head of queue
  wire [NK_OP_W-1:0] head_op;
  wire [NK_SIZE_W-1:0] head_size;
  wire [NK_PADDR_W-1:0] head_addr;
  wire [NK_BLOCK_BYTES-1:0] head_mask;
  wire [NK_BLOCK_W-1:0] head_wdata;
  wire [NK_TAG_W-1:0] head_tag;
  wire [NK_NODE_X_W-1:0] head_dst_x;
  wire [NK_NODE_Y_W-1:0] head_dst_y;
  wire [FLITS_W-1:0] head_flits;
  wire [COST_W-1:0] head_cost;

  assign {head_op, head_size, head_addr, head_mask, head_wdata, head_tag, head_dst_x, head_dst_y,
          head_flits, head_cost} = issue_entry[issue_rptr_q];

  // ---------------------------------------------------------------- token buckets
  // Every partition keeps its own bucket so that a commit which moves the
  // tile finds the new partition's bucket in its programmed state.
  reg [BUCKET_W-1:0] bucket_q[0:NK_PARTS-1];
  reg [FLITS_W-1:0] flit_q;

  wire [BUCKET_W-1:0] own_tokens = bucket_q[part_i];
  wire                tokens_ok  = !mesh_en_i[part_i] ||
                                   (own_tokens >= {{(NK_BURST_W - COST_W + 1) {1'b0}}, head_cost,
                                                   {NK_RATE_FRAC{1'b0}}});
  wire start_flit = (flit_q == {FLITS_W{1'b0}});
  wire charge = inj_grant_i && start_flit;

  genvar part;
  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_bucket
      wire [NK_RATE_W-1:0] rate = mesh_rate_i[part*NK_RATE_W+:NK_RATE_W];
      wire [BUCKET_W-1:0] depth = {
        1'b0, mesh_burst_i[part*NK_BURST_W+:NK_BURST_W], {NK_RATE_FRAC{1'b0}}
      };
      wire [BUCKET_W:0] cost = {
        {(NK_BURST_W - COST_W + 2) {1'b0}}, head_cost, {NK_RATE_FRAC{1'b0}}
      };
      wire [BUCKET_W:0] filled = {1'b0, bucket_q[part]} + {{(BUCKET_W - NK_RATE_W + 1) {1'b0}}, rate};
      wire [BUCKET_W:0] spent = filled - cost;

      // While the head request of this partition waits to start, the bucket
      // may pass its burst by that request's cost, so tokens earned while it
      // waits for a VC, a credit or the link are not lost at the cap. After
      // the charge the level is back within the burst.
      wire waiting = (part_i == part) && !issue_empty && start_flit;
      wire [BUCKET_W:0] cap = {1'b0, depth} + (waiting ? cost : {(BUCKET_W + 1) {1'b0}});
      wire [BUCKET_W-1:0] keep = (filled > cap) ? cap[BUCKET_W-1:0] : filled[BUCKET_W-1:0];
      wire [BUCKET_W-1:0] take = (spent > {1'b0, depth}) ? depth : spent[BUCKET_W-1:0];

      // Both outcomes are formed ahead of the grant, which only selects one.
      wire [BUCKET_W-1:0] next = (charge && (part_i == part)) ? take : keep;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bucket_q[part] <= {BUCKET_W{1'b0}};
        end else if (!mesh_en_i[part]) begin
          bucket_q[part] <= depth;
        end else begin
          bucket_q[part] <= next;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- flit builder
  wire                   is_write = (head_op == NK_OP_WRITE);
  wire                   narrow = (head_size <= NK_SZ_8);
  wire [            1:0] first_beat = head_addr[5:4];
  wire [            1:0] beat = first_beat + flit_q[1:0] - 2'd1;
  wire [           63:0] head_word = head_wdata[head_addr[5:3]*NK_WORD_W+:NK_WORD_W];
  wire [           63:0] access_mask = head_mask >> {head_addr[5:4], 4'b0000};
  wire [          127:0] beat_data = head_wdata[beat*NK_PAYLOAD_W+:NK_PAYLOAD_W];

  reg  [           63:0] upper;
  reg  [           63:0] header;
  reg  [NK_F_TYPE_W-1:0] flit_type;

  always @(*) begin
    header                             = 64'd0;
    header[NK_H_OP_LSB+:NK_H_OP_W]     = head_op;
    header[NK_H_SIZE_LSB+:NK_H_SIZE_W] = head_size;
    header[NK_H_PART_LSB+:NK_PART_W]   = part_i;
    header[NK_H_TAG_LSB+:NK_H_TAG_W]   = head_tag;
    header[NK_H_SRCX_LSB+:NK_NODE_X_W] = tile_x;
    header[NK_H_SRCY_LSB+:NK_NODE_Y_W] = tile_y;
    header[NK_H_ADDR_LSB+:NK_PADDR_W]  = head_addr;

    if (narrow) begin
      upper = head_word;
    end else if (is_write) begin
      case (head_size)
        NK_SZ_16: upper = {48'd0, access_mask[15:0]};
        NK_SZ_32: upper = {32'd0, access_mask[31:0]};
        default:  upper = access_mask;
      endcase
    end else begin
      upper = 64'd0;
    end

    if (head_flits == 3'd1) begin
      flit_type = NK_FT_SINGLE;
    end else if (start_flit) begin
      flit_type = NK_FT_HEAD;
    end else if (flit_q == head_flits - 3'd1) begin
      flit_type = NK_FT_TAIL;
    end else begin
      flit_type = NK_FT_BODY;
    end
  end

  wire [NK_PAYLOAD_W-1:0] payload = start_flit ? {upper, header} : beat_data;

  assign inj_vc_o = vc_i;
  assign inj_valid_o = !issue_empty && (!start_flit || tokens_ok);
  assign inj_flit_o = {
    {NK_AGE_W{1'b0}}, head_dst_y, head_dst_x, vc_i, NK_VNET_REQ, flit_type, payload
  };

  // ---------------------------------------------------------------- flit counter
  wire last_flit = (flit_q == head_flits - 3'd1);

  assign pop = inj_grant_i && last_flit;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= {FLITS_W{1'b0}};
    end else if (inj_grant_i) begin
      flit_q <= last_flit ? {FLITS_W{1'b0}} : flit_q + 3'd1;
    end
  end

endmodule
