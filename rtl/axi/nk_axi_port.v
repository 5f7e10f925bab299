// ============================================================================
// nk_axi_port.v : one mesh port of the AXI master
// ============================================================================

module nk_axi_port (
    clk_i,
    rst_ni,
    win_i,
    in_flit_valid_i,
    in_flit_i,
    in_credit_valid_o,
    in_credit_vc_o,
    out_flit_valid_o,
    out_flit_o,
    out_credit_valid_i,
    out_credit_vc_i,
    asm_valid_o,
    asm_ready_i,
    asm_op_o,
    asm_size_o,
    asm_part_o,
    asm_tag_o,
    asm_srcx_o,
    asm_addr_o,
    asm_mask_o,
    asm_data_o,
    asm_blocked_o,
    asm_busy_o,
    done_i,
    take_o,
    take_id_o,
    ctx_op_i,
    ctx_size_i,
    ctx_part_i,
    ctx_tag_i,
    ctx_srcx_i,
    ctx_vc_i,
    ctx_addr_i,
    ctx_status_i,
    rd_req_o,
    rd_addr_o,
    rd_gnt_i,
    rd_data_i,
    free_o,
    free_id_o,
    rep_valid_o,
    rep_ready_i,
    rep_kind_o,
    rep_op_o,
    rep_node_o,
    rep_part_o,
    rep_addr_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  parameter ROW = 0;

  localparam VCS = NK_VCS_PER_VNET;
  localparam IDS = 64;
  localparam ID_W = 6;
  localparam BEAT_W = 256;
  localparam RD_ADDR_W = ID_W + 1;
  localparam ENTRY_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam WIN_ALL_W = NK_PARTS * NK_WINDOWS * NK_CFG_WIN_W;
  localparam WIN_PART_W = NK_WINDOWS * NK_CFG_WIN_W;
  localparam LANE_W = NK_PAYLOAD_W;
  localparam [1:0] ROW_Y = ROW;

  // Assembly states
  localparam [1:0] AS_EMPTY = 2'd0;
  localparam [1:0] AS_BUSY = 2'd1;
  localparam [1:0] AS_FULL = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire [WIN_ALL_W-1:0] win_i;
  input wire in_flit_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  output wire in_credit_valid_o;
  output wire [NK_VCID_W-1:0] in_credit_vc_o;
  output wire out_flit_valid_o;
  output wire [NK_FLIT_W-1:0] out_flit_o;
  input wire out_credit_valid_i;
  input wire [NK_VCID_W-1:0] out_credit_vc_i;
  output wire [VCS-1:0] asm_valid_o;
  input wire [VCS-1:0] asm_ready_i;
  output wire [VCS*NK_OP_W-1:0] asm_op_o;
  output wire [VCS*NK_SIZE_W-1:0] asm_size_o;
  output wire [VCS*NK_PART_W-1:0] asm_part_o;
  output wire [VCS*NK_TAG_W-1:0] asm_tag_o;
  output wire [VCS*NK_NODE_X_W-1:0] asm_srcx_o;
  output wire [VCS*NK_PADDR_W-1:0] asm_addr_o;
  output wire [VCS*NK_BLOCK_BYTES-1:0] asm_mask_o;
  output wire [VCS*NK_BLOCK_W-1:0] asm_data_o;
  output wire [VCS-1:0] asm_blocked_o;
  output reg [NK_PARTS-1:0] asm_busy_o;
  input wire [IDS-1:0] done_i;
  output wire take_o;
  output wire [ID_W-1:0] take_id_o;
  input wire [NK_OP_W-1:0] ctx_op_i;
  input wire [NK_SIZE_W-1:0] ctx_size_i;
  input wire [NK_PART_W-1:0] ctx_part_i;
  input wire [NK_TAG_W-1:0] ctx_tag_i;
  input wire [NK_NODE_X_W-1:0] ctx_srcx_i;
  input wire ctx_vc_i;
  input wire [NK_PADDR_W-1:0] ctx_addr_i;
  input wire [NK_STATUS_W-1:0] ctx_status_i;
  output wire rd_req_o;
  output wire [RD_ADDR_W-1:0] rd_addr_o;
  input wire rd_gnt_i;
  input wire [BEAT_W-1:0] rd_data_i;
  output wire free_o;
  output wire [ID_W-1:0] free_id_o;
  output wire rep_valid_o;
  input wire rep_ready_i;
  output wire [NK_ERR_KIND_W-1:0] rep_kind_o;
  output wire [NK_OP_W-1:0] rep_op_o;
  output wire [NK_NODE_W-1:0] rep_node_o;
  output wire [NK_PART_W-1:0] rep_part_o;
  output wire [NK_PADDR_W-1:0] rep_addr_o;

  // ==========================================================================
  // Ejection buffers
  // ==========================================================================

  wire [        VCS-1:0] ej_nonempty;
  wire [VCS*ENTRY_W-1:0] ej_head;
  wire [        VCS-1:0] ej_pop;
  wire                   in_vnet;
  wire                   in_vc;

  assign in_vnet = in_flit_i[NK_F_VNET];
  assign in_vc   = in_flit_i[NK_F_VC];

  genvar v;
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_ej
      reg  [ENTRY_W-1:0] mem_q   [0:NK_VC_DEPTH-1];
      reg  [        1:0] wr_q;
      reg  [        1:0] rd_q;
      reg  [        2:0] count_q;
      wire               push;

      assign push = in_flit_valid_i && (in_vnet == NK_VNET_REQ) && (in_vc == v);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_q    <= 2'd0;
          rd_q    <= 2'd0;
          count_q <= 3'd0;
        end else begin
          if (push) begin
            wr_q <= wr_q + 2'd1;
          end
          if (ej_pop[v]) begin
            rd_q <= rd_q + 2'd1;
          end
          if (push && !ej_pop[v]) begin
            count_q <= count_q + 3'd1;
          end else if (!push && ej_pop[v]) begin
            count_q <= count_q - 3'd1;
          end
        end
      end

      always @(posedge clk_i) begin
        if (push) begin
          mem_q[wr_q] <= in_flit_i[ENTRY_W-1:0];
        end
      end

      assign ej_nonempty[v]              = count_q != 3'd0;
      assign ej_head[v*ENTRY_W+:ENTRY_W] = mem_q[rd_q];
    end
  endgenerate

  // ==========================================================================
  // Flit pick and credit return
  // ==========================================================================

  reg  [    1:0] as_state_q  [0:VCS-1];
  wire [VCS-1:0] pick_cand;
  wire           pick_valid;
  wire           pick_vc;
  reg            pick_prio_q;

  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_cand
      assign pick_cand[v] = ej_nonempty[v] && ((as_state_q[v] != AS_FULL) || asm_ready_i[v]);
      assign ej_pop[v]    = pick_valid && (pick_vc == v);
    end
  endgenerate

  assign pick_valid = |pick_cand;
  assign pick_vc    = (pick_cand[0] && pick_cand[1]) ? pick_prio_q : pick_cand[1];

  // Response-vnet flits are never addressed here. They are dropped, and
  // their credits are paid back in cycles without a request credit.
  reg  [          2:0] owed_q         [0:VCS-1];
  wire                 owed_any;
  wire                 owed_vc;
  wire                 owed_pay;
  reg                  credit_valid_q;
  reg  [NK_VCID_W-1:0] credit_vc_q;

  assign owed_any = (owed_q[0] != 3'd0) || (owed_q[1] != 3'd0);
  assign owed_vc  = owed_q[0] == 3'd0;
  assign owed_pay = !pick_valid && owed_any;

  always @(posedge clk_i or negedge rst_ni) begin : credit_regs
    integer n;
    if (!rst_ni) begin
      pick_prio_q    <= 1'b0;
      credit_valid_q <= 1'b0;
      credit_vc_q    <= {NK_VCID_W{1'b0}};
      for (n = 0; n < VCS; n = n + 1) begin
        owed_q[n] <= 3'd0;
      end
    end else begin
      if (pick_valid) begin
        pick_prio_q <= !pick_vc;
      end
      credit_valid_q <= pick_valid || owed_any;
      credit_vc_q    <= pick_valid ? {NK_VNET_REQ, pick_vc} : {NK_VNET_RSP, owed_vc};
      for (n = 0; n < VCS; n = n + 1) begin
        if (in_flit_valid_i && in_vnet == NK_VNET_RSP && in_vc == n[0]) begin
          if (!(owed_pay && owed_vc == n[0])) begin
            owed_q[n] <= owed_q[n] + 3'd1;
          end
        end else if (owed_pay && owed_vc == n[0]) begin
          owed_q[n] <= owed_q[n] - 3'd1;
        end
      end
    end
  end

  assign in_credit_valid_o = credit_valid_q;
  assign in_credit_vc_o    = credit_vc_q;

  // ==========================================================================
  // Head decode and window check
  // ==========================================================================

  wire [       ENTRY_W-1:0] fl;
  wire [   NK_F_TYPE_W-1:0] fl_type;
  wire                      fl_is_head;
  wire                      fl_is_single;
  wire [       NK_OP_W-1:0] fl_op;
  wire [     NK_SIZE_W-1:0] fl_size;
  wire [     NK_PART_W-1:0] fl_part;
  wire [      NK_TAG_W-1:0] fl_tag;
  wire [   NK_NODE_X_W-1:0] fl_srcx;
  wire [    NK_PADDR_W-1:0] fl_addr;
  wire [     NK_WORD_W-1:0] fl_word;
  wire                      fl_allow;
  wire                      fl_legal;
  wire                      fl_blocked;
  reg  [               7:0] fl_bytes;
  reg  [NK_BLOCK_BYTES-1:0] fl_span;
  reg  [NK_BLOCK_BYTES-1:0] fl_mask;
  reg  [NK_BLOCK_BYTES-1:0] fl_word_mask;

  assign fl           = ej_head[pick_vc*ENTRY_W+:ENTRY_W];
  assign fl_type      = fl[NK_F_TYPE_LSB+:NK_F_TYPE_W];
  assign fl_is_head   = (fl_type == NK_FT_HEAD) || (fl_type == NK_FT_SINGLE);
  assign fl_is_single = fl_type == NK_FT_SINGLE;
  assign fl_op        = fl[NK_H_OP_LSB+:NK_H_OP_W];
  assign fl_size      = fl[NK_H_SIZE_LSB+:NK_H_SIZE_W];
  assign fl_part      = fl[NK_H_PART_LSB+:NK_PART_W];
  assign fl_tag       = fl[NK_H_TAG_LSB+:NK_H_TAG_W];
  assign fl_srcx      = fl[NK_H_SRCX_LSB+:NK_NODE_X_W];
  assign fl_addr      = fl[NK_H_ADDR_LSB+:NK_PADDR_W];
  assign fl_word      = fl[NK_H_DATA_LSB+:NK_WORD_W];

  // Only the windows of a partition block are kept here. The check does
  // not look at the other fields, which are passed as zero.
  nk_win_check u_win (
      .cfg_part_i ({{(NK_CFG_PART_W - WIN_PART_W) {1'b0}}, win_i[fl_part*WIN_PART_W+:WIN_PART_W]}),
      .addr_i     (fl_addr),
      .op_i       (fl_op),
      .permitted_o(fl_allow)
  );

  assign fl_legal = ((fl_op == NK_OP_READ) || (fl_op == NK_OP_FETCH) || (fl_op == NK_OP_WRITE)) &&
                    (fl_size <= NK_SZ_64) && (fl_addr >= NK_DRAM_BASE);
  assign fl_blocked = !(fl_legal && fl_allow);

  // Byte enables in block lanes
  always @(*) begin : byte_enables
    integer b;
    case (fl_size)
      NK_SZ_1: fl_bytes = 8'h01;
      NK_SZ_2: fl_bytes = 8'h03;
      NK_SZ_4: fl_bytes = 8'h0f;
      default: fl_bytes = 8'hff;
    endcase
    fl_bytes = fl_bytes << fl_addr[2:0];
    case (fl_size)
      NK_SZ_16: fl_span = {48'd0, 16'hffff};
      NK_SZ_32: fl_span = {32'd0, 32'hffff_ffff};
      default:  fl_span = {NK_BLOCK_BYTES{1'b1}};
    endcase
    for (b = 0; b < NK_BLOCK_WORDS; b = b + 1) begin
      fl_word_mask[b*8+:8] = (fl_addr[5:3] == b[2:0]) ? fl_bytes : 8'd0;
    end
    if (fl_op != NK_OP_WRITE) begin
      fl_mask = {NK_BLOCK_BYTES{1'b0}};
    end else if (fl_is_single) begin
      fl_mask = fl_word_mask;
    end else begin
      fl_mask = (fl[NK_H_DATA_LSB+:NK_BLOCK_BYTES] & fl_span) << {fl_addr[5:4], 4'd0};
    end
  end

  // ==========================================================================
  // Request assembly, one per VC
  // ==========================================================================

  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_as
      reg  [       NK_OP_W-1:0] op_q;
      reg  [     NK_SIZE_W-1:0] size_q;
      reg  [     NK_PART_W-1:0] part_q;
      reg  [      NK_TAG_W-1:0] tag_q;
      reg  [   NK_NODE_X_W-1:0] srcx_q;
      reg  [    NK_PADDR_W-1:0] addr_q;
      reg  [NK_BLOCK_BYTES-1:0] mask_q;
      reg  [    NK_BLOCK_W-1:0] data_q;
      reg                       blocked_q;
      reg  [               1:0] index_q;
      wire                      take_flit;
      wire [               1:0] lane;

      assign take_flit = ej_pop[v];
      assign lane      = addr_q[5:4] + index_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          as_state_q[v] <= AS_EMPTY;
          index_q       <= 2'd0;
          part_q        <= {NK_PART_W{1'b0}};
        end else if (take_flit && fl_is_head) begin
          as_state_q[v] <= fl_is_single ? AS_FULL : AS_BUSY;
          index_q       <= 2'd0;
          part_q        <= fl_part;
        end else if (take_flit && as_state_q[v] == AS_BUSY) begin
          index_q <= index_q + 2'd1;
          if (fl_type == NK_FT_TAIL) begin
            as_state_q[v] <= AS_FULL;
          end
        end else if (asm_ready_i[v] && as_state_q[v] == AS_FULL) begin
          as_state_q[v] <= AS_EMPTY;
        end
      end

      always @(posedge clk_i) begin
        if (take_flit && fl_is_head) begin
          op_q      <= fl_op;
          size_q    <= fl_size;
          tag_q     <= fl_tag;
          srcx_q    <= fl_srcx;
          addr_q    <= fl_addr;
          mask_q    <= fl_mask;
          blocked_q <= fl_blocked;
          data_q    <= {NK_BLOCK_WORDS{fl_word}};
        end else if (take_flit && as_state_q[v] == AS_BUSY) begin
          data_q[lane*LANE_W+:LANE_W] <= fl[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W];
        end
      end

      assign asm_valid_o[v]                               = as_state_q[v] == AS_FULL;
      assign asm_op_o[v*NK_OP_W+:NK_OP_W]                 = op_q;
      assign asm_size_o[v*NK_SIZE_W+:NK_SIZE_W]           = size_q;
      assign asm_part_o[v*NK_PART_W+:NK_PART_W]           = part_q;
      assign asm_tag_o[v*NK_TAG_W+:NK_TAG_W]              = tag_q;
      assign asm_srcx_o[v*NK_NODE_X_W+:NK_NODE_X_W]       = srcx_q;
      assign asm_addr_o[v*NK_PADDR_W+:NK_PADDR_W]         = addr_q;
      assign asm_mask_o[v*NK_BLOCK_BYTES+:NK_BLOCK_BYTES] = mask_q;
      assign asm_data_o[v*NK_BLOCK_W+:NK_BLOCK_W]         = data_q;
      assign asm_blocked_o[v]                             = blocked_q;
    end
  endgenerate

  always @(*) begin : busy_collect
    integer a;
    asm_busy_o = {NK_PARTS{1'b0}};
    for (a = 0; a < VCS; a = a + 1) begin
      if (as_state_q[a] != AS_EMPTY) begin
        asm_busy_o[asm_part_o[a*NK_PART_W+:NK_PART_W]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Response pick
  // ==========================================================================

  reg [ID_W-1:0] eg_ptr_q;
  reg [ID_W-1:0] eg_pick;
  reg [ IDS-1:0] eg_upper;
  reg            eg_upper_any;

  always @(*) begin : response_pick
    integer i;
    for (i = 0; i < IDS; i = i + 1) begin
      eg_upper[i] = done_i[i] && (i >= eg_ptr_q);
    end
    eg_upper_any = |eg_upper;
    eg_pick      = {ID_W{1'b0}};
    for (i = IDS - 1; i >= 0; i = i - 1) begin
      if (eg_upper_any ? eg_upper[i] : done_i[i]) begin
        eg_pick = i[ID_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Response packetizer
  // ==========================================================================

  reg                    eg_active_q;
  reg  [       ID_W-1:0] eg_id_q;
  reg  [    NK_OP_W-1:0] eg_op_q;
  reg  [  NK_SIZE_W-1:0] eg_size_q;
  reg  [  NK_PART_W-1:0] eg_part_q;
  reg  [   NK_TAG_W-1:0] eg_tag_q;
  reg  [NK_NODE_X_W-1:0] eg_dstx_q;
  reg                    eg_vc_q;
  reg  [ NK_PADDR_W-1:0] eg_addr_q;
  reg  [NK_STATUS_W-1:0] eg_status_q;
  reg  [            2:0] eg_step_q;
  reg                    eg_rep_q;
  reg  [     BEAT_W-1:0] eg_buf_q;
  reg                    eg_buf_valid_q;
  reg                    eg_buf_beat_q;
  reg                    eg_pend_q;
  reg                    eg_pend_beat_q;
  reg  [NK_CREDIT_W-1:0] eg_credit_q    [0:VCS-1];

  reg  [            2:0] eg_flits;
  wire                   eg_is_ack;
  wire                   eg_need_data;
  wire [            2:0] eg_last;
  wire                   eg_is_last;
  wire [            1:0] eg_lane_cur;
  wire                   eg_cur_needs;
  wire                   eg_next_needs;
  wire                   eg_cur_beat;
  wire                   eg_next_beat;
  wire                   eg_eff_valid;
  wire                   eg_eff_beat;
  wire [     BEAT_W-1:0] eg_eff_data;
  wire                   eg_miss;
  wire                   eg_have;
  wire                   eg_credit_ok;
  wire                   eg_fire;
  wire                   eg_fire_last;
  wire                   eg_take;

  assign eg_is_ack    = eg_op_q == NK_OP_WRITE;
  assign eg_need_data = !eg_is_ack && (eg_status_q == NK_ST_OK);

  always @(*) begin
    if (eg_is_ack || eg_size_q <= NK_SZ_8) begin
      eg_flits = 3'd1;
    end else if (eg_size_q == NK_SZ_16) begin
      eg_flits = 3'd2;
    end else if (eg_size_q == NK_SZ_32) begin
      eg_flits = 3'd3;
    end else begin
      eg_flits = 3'd5;
    end
  end

  // Flit k > 0 carries block lane addr[5:4] + k - 1. Only a 64-byte burst
  // has two beats, lanes 0 and 1 in beat 0 and lanes 2 and 3 in beat 1.
  assign eg_last = eg_flits - 3'd1;
  assign eg_is_last = eg_step_q == eg_last;
  assign eg_lane_cur = eg_addr_q[5:4] + eg_step_q[1:0] - 2'd1;
  assign eg_cur_needs = eg_need_data && ((eg_flits == 3'd1) || (eg_step_q != 3'd0));
  assign eg_next_needs = eg_need_data && !eg_is_last;
  assign eg_cur_beat = (eg_size_q == NK_SZ_64) && (eg_step_q != 3'd0) && eg_lane_cur[1];
  assign eg_next_beat = (eg_size_q == NK_SZ_64) && eg_step_q[1];

  assign eg_eff_valid = eg_pend_q || eg_buf_valid_q;
  assign eg_eff_beat = eg_pend_q ? eg_pend_beat_q : eg_buf_beat_q;
  assign eg_eff_data = eg_pend_q ? rd_data_i : eg_buf_q;

  assign eg_miss = eg_cur_needs && !(eg_eff_valid && eg_eff_beat == eg_cur_beat);
  assign eg_have = !eg_miss;
  assign eg_credit_ok = eg_credit_q[eg_vc_q] != {NK_CREDIT_W{1'b0}};
  assign eg_fire = eg_active_q && eg_have && eg_credit_ok && !(eg_is_last && eg_rep_q);
  assign eg_fire_last = eg_fire && eg_is_last;
  assign eg_take = (!eg_active_q || eg_fire_last) && (|done_i);

  // ---------------------------------------------------------------- beat fetch
  assign rd_req_o  = eg_active_q &&
                     (eg_miss || (eg_fire && eg_next_needs &&
                                  !(eg_eff_valid && eg_eff_beat == eg_next_beat)));
  assign rd_addr_o = {eg_id_q, eg_miss ? eg_cur_beat : eg_next_beat};

  // ---------------------------------------------------------------- flit build
  reg  [NK_PAYLOAD_W-1:0] eg_payload;
  reg  [ NK_F_TYPE_W-1:0] eg_type;
  reg  [   NK_FLIT_W-1:0] eg_flit;

  always @(*) begin
    eg_payload = {NK_PAYLOAD_W{1'b0}};
    if (eg_step_q == 3'd0) begin
      eg_payload[NK_H_OP_LSB+:NK_H_OP_W]         = eg_is_ack ? NK_RSP_ACK : NK_RSP_DATA;
      eg_payload[NK_H_SIZE_LSB+:NK_H_SIZE_W]     = eg_size_q;
      eg_payload[NK_H_PART_LSB+:NK_PART_W]       = eg_part_q;
      eg_payload[NK_H_TAG_LSB+:NK_H_TAG_W]       = eg_tag_q;
      eg_payload[NK_H_SRCX_LSB+:NK_NODE_X_W]     = NK_X_WEST;
      eg_payload[NK_H_SRCY_LSB+:NK_NODE_Y_W]     = ROW_Y;
      eg_payload[NK_H_STATUS_LSB+:NK_H_STATUS_W] = eg_status_q;
      if (eg_flits == 3'd1 && eg_need_data) begin
        eg_payload[NK_H_DATA_LSB+:NK_WORD_W] = eg_eff_data[eg_addr_q[4:3]*NK_WORD_W+:NK_WORD_W];
      end
    end else if (eg_need_data) begin
      eg_payload = eg_eff_data[eg_lane_cur[0]*LANE_W+:LANE_W];
    end

    if (eg_flits == 3'd1) begin
      eg_type = NK_FT_SINGLE;
    end else if (eg_step_q == 3'd0) begin
      eg_type = NK_FT_HEAD;
    end else if (eg_is_last) begin
      eg_type = NK_FT_TAIL;
    end else begin
      eg_type = NK_FT_BODY;
    end

    eg_flit                                 = {NK_FLIT_W{1'b0}};
    eg_flit[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W] = eg_payload;
    eg_flit[NK_F_TYPE_LSB+:NK_F_TYPE_W]     = eg_type;
    eg_flit[NK_F_VNET]                      = NK_VNET_RSP;
    eg_flit[NK_F_VC]                        = eg_vc_q;
    eg_flit[NK_F_DSTX_LSB+:NK_NODE_X_W]     = eg_dstx_q;
    eg_flit[NK_F_DSTY_LSB+:NK_NODE_Y_W]     = ROW_Y;
  end

  // ---------------------------------------------------------------- packetizer state
  reg                 out_valid_q;
  reg [NK_FLIT_W-1:0] out_flit_q;

  always @(posedge clk_i or negedge rst_ni) begin : packetizer_regs
    integer n;
    if (!rst_ni) begin
      eg_active_q    <= 1'b0;
      eg_step_q      <= 3'd0;
      eg_rep_q       <= 1'b0;
      eg_buf_valid_q <= 1'b0;
      eg_pend_q      <= 1'b0;
      eg_ptr_q       <= {ID_W{1'b0}};
      out_valid_q    <= 1'b0;
      for (n = 0; n < VCS; n = n + 1) begin
        eg_credit_q[n] <= NK_VC_DEPTH[NK_CREDIT_W-1:0];
      end
    end else begin
      out_valid_q <= eg_fire;

      eg_pend_q   <= rd_req_o && rd_gnt_i;
      if (eg_pend_q) begin
        eg_buf_valid_q <= 1'b1;
      end

      if (eg_fire) begin
        eg_step_q <= eg_step_q + 3'd1;
      end
      if (eg_fire_last) begin
        eg_active_q <= 1'b0;
      end
      if (rep_ready_i) begin
        eg_rep_q <= 1'b0;
      end

      if (eg_take) begin
        eg_active_q    <= 1'b1;
        eg_step_q      <= 3'd0;
        eg_buf_valid_q <= 1'b0;
        eg_rep_q       <= ctx_status_i != NK_ST_OK;
        eg_ptr_q       <= eg_pick + 1'b1;
      end

      for (n = 0; n < VCS; n = n + 1) begin
        if (out_credit_valid_i && out_credit_vc_i == {NK_VNET_RSP, n[0]}) begin
          if (!(eg_fire && eg_vc_q == n[0])) begin
            eg_credit_q[n] <= eg_credit_q[n] + 1'b1;
          end
        end else if (eg_fire && eg_vc_q == n[0]) begin
          eg_credit_q[n] <= eg_credit_q[n] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (eg_fire) begin
      out_flit_q <= eg_flit;
    end
    if (eg_pend_q) begin
      eg_buf_q      <= rd_data_i;
      eg_buf_beat_q <= eg_pend_beat_q;
    end
    if (rd_req_o && rd_gnt_i) begin
      eg_pend_beat_q <= rd_addr_o[0];
    end
    if (eg_take) begin
      eg_id_q     <= eg_pick;
      eg_op_q     <= ctx_op_i;
      eg_size_q   <= ctx_size_i;
      eg_part_q   <= ctx_part_i;
      eg_tag_q    <= ctx_tag_i;
      eg_dstx_q   <= ctx_srcx_i;
      eg_vc_q     <= ctx_vc_i;
      eg_addr_q   <= ctx_addr_i;
      eg_status_q <= ctx_status_i;
    end
  end

  assign out_flit_valid_o = out_valid_q;
  assign out_flit_o       = out_flit_q;
  assign take_o           = eg_take;
  assign take_id_o        = eg_pick;
  assign free_o           = eg_fire_last;
  assign free_id_o        = eg_id_q;

  // ---------------------------------------------------------------- error report
  assign rep_valid_o      = eg_active_q && eg_rep_q;
  assign rep_kind_o       = (eg_status_q == NK_ST_ACCESS) ? NK_ERR_WINDOW : NK_ERR_BUS;
  assign rep_op_o         = eg_op_q;
  assign rep_node_o       = {ROW_Y, eg_dstx_q};
  assign rep_part_o       = eg_part_q;
  assign rep_addr_o       = eg_addr_q;

endmodule
