// ============================================================================
// nk_part_ep.v : mesh endpoint and hart-visible registers
// ============================================================================

module nk_part_ep (
    clk_i,
    rst_ni,
    in_flit_valid_i,
    in_flit_i,
    in_credit_valid_o,
    in_credit_vc_o,
    out_flit_valid_o,
    out_flit_o,
    out_credit_valid_i,
    out_credit_vc_i,
    tile_part_i,
    safety_i,
    mtime_i,
    mtimecmp_i,
    msip_i,
    barrier_mask_i,
    irq_status_i,
    hist_wrptr_i,
    hist_rdptr_o,
    cmp_we_o,
    cmp_hart_o,
    cmp_half_o,
    cmp_data_o,
    msip_we_o,
    msip_hart_o,
    msip_data_o,
    arrive_o,
    arrive_group_o,
    arrive_hart_o,
    safe_clear_o,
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

  localparam VCS = NK_VCS_PER_VNET;
  localparam ENTRY_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam COUNT_W = 3;
  localparam TIME_W = 64;
  localparam GROUP_W = 3;
  localparam OFF_W = NK_CTRL_SIZE_LOG;
  localparam [NK_PADDR_W-OFF_W-1:0] CTRL_PAGE = NK_CTRL_BASE[NK_PADDR_W-1:OFF_W];

  input wire clk_i;
  input wire rst_ni;
  input wire in_flit_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  output wire in_credit_valid_o;
  output wire [NK_VCID_W-1:0] in_credit_vc_o;
  output wire out_flit_valid_o;
  output wire [NK_FLIT_W-1:0] out_flit_o;
  input wire out_credit_valid_i;
  input wire [NK_VCID_W-1:0] out_credit_vc_i;
  input wire [NK_TILES*NK_PART_W-1:0] tile_part_i;
  input wire [NK_PART_W-1:0] safety_i;
  input wire [TIME_W-1:0] mtime_i;
  input wire [NK_HARTS*TIME_W-1:0] mtimecmp_i;
  input wire [NK_HARTS-1:0] msip_i;
  input wire [NK_BARRIERS*NK_HARTS-1:0] barrier_mask_i;
  input wire [NK_IRQ_SRCS-1:0] irq_status_i;
  input wire [31:0] hist_wrptr_i;
  output wire [31:0] hist_rdptr_o;
  output wire cmp_we_o;
  output wire [NK_HART_W-1:0] cmp_hart_o;
  output wire [1:0] cmp_half_o;
  output wire [TIME_W-1:0] cmp_data_o;
  output wire msip_we_o;
  output wire [NK_HART_W-1:0] msip_hart_o;
  output wire msip_data_o;
  output wire arrive_o;
  output wire [GROUP_W-1:0] arrive_group_o;
  output wire [NK_HART_W-1:0] arrive_hart_o;
  output wire [NK_IRQ_SRCS-2:0] safe_clear_o;
  output wire rep_valid_o;
  input wire rep_ready_i;
  output wire [NK_ERR_KIND_W-1:0] rep_kind_o;
  output wire [NK_OP_W-1:0] rep_op_o;
  output wire [NK_NODE_W-1:0] rep_node_o;
  output wire [NK_PART_W-1:0] rep_part_o;
  output wire [NK_PADDR_W-1:0] rep_addr_o;


  // ==========================================================================
  // Ejection buffers and request collection
  // ==========================================================================

  wire [ VCS*ENTRY_W-1:0] ej_head;
  wire [ VCS*COUNT_W-1:0] ej_count;
  reg  [         VCS-1:0] pick_cand;
  wire [         VCS-1:0] ej_pop;
  wire                    pick_valid;
  wire                    pick_vc;
  reg                     pick_prio_q;
  wire                    rq_free;
  wire [     ENTRY_W-1:0] fl;
  wire [ NK_F_TYPE_W-1:0] fl_type;
  wire                    fl_done;

  // A multi-flit request keeps its head here until its tail is taken.
  reg  [NK_PAYLOAD_W-1:0] mh_head_q   [0:VCS-1];

  nk_ep_buf u_ej (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .in_flit_valid_i  (in_flit_valid_i),
      .in_flit_i        (in_flit_i),
      .in_credit_valid_o(in_credit_valid_o),
      .in_credit_vc_o   (in_credit_vc_o),
      .head_o           (ej_head),
      .count_o          (ej_count),
      .pop_i            (ej_pop)
  );

  // Alternate between the VCs when both can move, so neither starves.
  always @(*) begin : pick_select
    integer n;
    for (n = 0; n < VCS; n = n + 1) begin
      pick_cand[n] = (ej_count[n*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}}) &&
                     (rq_free || (ej_head[n*ENTRY_W+NK_F_TYPE_LSB+:NK_F_TYPE_W] == NK_FT_HEAD) ||
                      (ej_head[n*ENTRY_W+NK_F_TYPE_LSB+:NK_F_TYPE_W] == NK_FT_BODY));
    end
  end

  assign pick_valid = |pick_cand;
  assign pick_vc    = (pick_cand[0] && pick_cand[1]) ? pick_prio_q : pick_cand[1];
  assign ej_pop[0]  = pick_valid && !pick_vc;
  assign ej_pop[1]  = pick_valid && pick_vc;
  assign fl         = ej_head[pick_vc*ENTRY_W+:ENTRY_W];
  assign fl_type    = fl[NK_F_TYPE_LSB+:NK_F_TYPE_W];
  assign fl_done    = pick_valid && ((fl_type == NK_FT_SINGLE) || (fl_type == NK_FT_TAIL));

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_prio_q <= 1'b0;
    end else if (pick_valid) begin
      pick_prio_q <= !pick_vc;
    end
  end

  always @(posedge clk_i) begin
    if (pick_valid && fl_type == NK_FT_HEAD) begin
      mh_head_q[pick_vc] <= fl[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W];
    end
  end

  // ---------------------------------------------------------------- request register
  reg                     rq_valid_q;
  reg  [NK_PAYLOAD_W-1:0] rq_flit_q;
  reg                     rq_multi_q;
  reg                     rq_vc_q;
  wire                    rq_done;
  wire                    unused_header;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_valid_q <= 1'b0;
    end else if (fl_done) begin
      rq_valid_q <= 1'b1;
    end else if (rq_done) begin
      rq_valid_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (fl_done) begin
      rq_flit_q  <= (fl_type == NK_FT_TAIL) ? mh_head_q[pick_vc] : fl[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W];
      rq_multi_q <= fl_type == NK_FT_TAIL;
      rq_vc_q <= pick_vc;
    end
  end

  // ==========================================================================
  // Access rules
  // ==========================================================================

  wire [    NK_OP_W-1:0] rq_op;
  wire [  NK_SIZE_W-1:0] rq_size;
  wire [  NK_PART_W-1:0] rq_part;
  wire [   NK_TAG_W-1:0] rq_tag;
  wire [NK_NODE_X_W-1:0] rq_srcx;
  wire [NK_NODE_Y_W-1:0] rq_srcy;
  wire [ NK_PADDR_W-1:0] rq_addr;
  wire [      OFF_W-1:0] rq_off;
  wire [  NK_WORD_W-1:0] rq_wdata;
  wire [           31:0] rq_wword;
  wire [  NK_HART_W-1:0] hart;
  wire [  NK_PART_W-1:0] hart_part;
  wire                   is_tile;
  wire                   hart_safe;
  wire                   is_read;
  wire                   is_write;
  wire                   size4;
  wire                   size8;
  wire                   basic_ok;
  wire [  NK_HART_W-1:0] msip_hart;
  wire [  NK_HART_W-1:0] cmp_hart;
  wire [    GROUP_W-1:0] group;
  wire [   NK_HARTS-1:0] group_mask;
  wire                   sel_msip;
  wire                   sel_cmp;
  wire                   sel_mtime;
  wire                   sel_arrive;
  wire                   sel_cause;
  wire                   sel_clear;
  wire                   sel_rdptr;
  wire                   sel_wrptr;
  reg                    allowed;
  reg  [  NK_WORD_W-1:0] rdata;
  reg  [           31:0] reg32;
  reg                    is_reg32;
  reg  [  NK_WORD_W-1:0] reg64;
  reg  [           31:0] hist_rdptr_q;

  assign unused_header = ^rq_flit_q[NK_H_DATA_LSB-1:NK_H_ADDR_LSB+NK_PADDR_W];
  assign rq_op = rq_flit_q[NK_H_OP_LSB+:NK_H_OP_W];
  assign rq_size = rq_flit_q[NK_H_SIZE_LSB+:NK_H_SIZE_W];
  assign rq_part = rq_flit_q[NK_H_PART_LSB+:NK_PART_W];
  assign rq_tag = rq_flit_q[NK_H_TAG_LSB+:NK_H_TAG_W];
  assign rq_srcx = rq_flit_q[NK_H_SRCX_LSB+:NK_NODE_X_W];
  assign rq_srcy = rq_flit_q[NK_H_SRCY_LSB+:NK_NODE_Y_W];
  assign rq_addr = rq_flit_q[NK_H_ADDR_LSB+:NK_PADDR_W];
  assign rq_off = rq_addr[OFF_W-1:0];
  assign rq_wdata = rq_flit_q[NK_H_DATA_LSB+:NK_WORD_W];
  assign rq_wword = rq_addr[2] ? rq_wdata[63:32] : rq_wdata[31:0];

  // Tile columns have x codes 1 to 4
  assign is_tile = (rq_srcx != NK_X_WEST) && (rq_srcx < NK_X_EAST);
  assign hart = {rq_srcy, rq_srcx[1:0] - 2'd1};
  assign hart_part = tile_part_i[hart*NK_PART_W+:NK_PART_W];
  assign hart_safe = hart_part == safety_i;
  assign is_read = rq_op == NK_OP_READ;
  assign is_write = rq_op == NK_OP_WRITE;
  assign size4 = rq_size == NK_SZ_4;
  assign size8 = rq_size == NK_SZ_8;
  assign basic_ok  = is_tile && !rq_multi_q && (is_read || is_write) &&
                     (rq_addr[NK_PADDR_W-1:OFF_W] == CTRL_PAGE);

  assign msip_hart = rq_off[5:2];
  assign cmp_hart = rq_off[6:3];
  assign group = rq_off[4:2];
  assign group_mask = barrier_mask_i[group*NK_HARTS+:NK_HARTS];
  assign sel_msip = rq_off[OFF_W-1:6] == NK_HR_MSIP[OFF_W-1:6];
  assign sel_cmp = rq_off[OFF_W-1:7] == NK_HR_MTIMECMP[OFF_W-1:7];
  assign sel_mtime = rq_off[OFF_W-1:3] == NK_HR_MTIME[OFF_W-1:3];
  assign sel_arrive = rq_off[OFF_W-1:5] == NK_HR_ARRIVE[OFF_W-1:5];
  assign sel_cause = rq_off == NK_HR_SAFE_CAUSE;
  assign sel_clear = rq_off == NK_HR_SAFE_CLEAR;
  assign sel_rdptr = rq_off == NK_HR_HIST_RDPTR;
  assign sel_wrptr = rq_off == NK_HR_HIST_WRPTR;

  always @(*) begin
    allowed  = 1'b0;
    is_reg32 = 1'b1;
    reg32    = 32'd0;
    reg64    = {NK_WORD_W{1'b0}};
    if (sel_msip) begin
      allowed  = size4 && (tile_part_i[msip_hart*NK_PART_W+:NK_PART_W] == hart_part);
      reg32[0] = msip_i[msip_hart];
    end else if (sel_cmp) begin
      allowed  = (size4 || size8) && (cmp_hart == hart);
      is_reg32 = 1'b0;
      reg64    = mtimecmp_i[cmp_hart*TIME_W+:TIME_W];
    end else if (sel_mtime) begin
      allowed  = (size4 || size8) && is_read;
      is_reg32 = 1'b0;
      reg64    = mtime_i;
    end else if (sel_arrive) begin
      allowed = size4 && is_write && group_mask[hart];
    end else if (sel_cause) begin
      allowed                = size4 && is_read && hart_safe;
      reg32[NK_IRQ_SRCS-1:0] = irq_status_i;
    end else if (sel_clear) begin
      allowed = size4 && is_write && hart_safe;
    end else if (sel_rdptr) begin
      allowed = size4 && hart_safe;
      reg32   = hist_rdptr_q;
    end else if (sel_wrptr) begin
      allowed = size4 && is_read && hart_safe;
      reg32   = hist_wrptr_i;
    end
    allowed = allowed && basic_ok;

    // Read data sits at its byte lanes in the aligned 8-byte word
    if (!allowed || !is_read) begin
      rdata = {NK_WORD_W{1'b0}};
    end else if (is_reg32) begin
      rdata = rq_addr[2] ? {reg32, 32'd0} : {32'd0, reg32};
    end else if (size8) begin
      rdata = reg64;
    end else begin
      rdata = rq_addr[2] ? {reg64[63:32], 32'd0} : {32'd0, reg64[31:0]};
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================

  reg  [ NK_CREDIT_W-1:0] credit_q    [0:VCS-1];
  reg  [             2:0] step_q;
  reg  [             2:0] flits;
  reg                     rep_valid_q;
  reg  [     NK_OP_W-1:0] rep_op_q;
  reg  [   NK_NODE_W-1:0] rep_node_q;
  reg  [   NK_PART_W-1:0] rep_part_q;
  reg  [  NK_PADDR_W-1:0] rep_addr_q;
  wire                    first;
  wire                    fire;
  wire                    act;
  reg  [NK_PAYLOAD_W-1:0] payload;
  reg  [ NK_F_TYPE_W-1:0] ftype;
  reg  [   NK_FLIT_W-1:0] flit;

  always @(*) begin
    if (is_write || rq_size <= NK_SZ_8) begin
      flits = 3'd1;
    end else if (rq_size == NK_SZ_16) begin
      flits = 3'd2;
    end else if (rq_size == NK_SZ_32) begin
      flits = 3'd3;
    end else begin
      flits = 3'd5;
    end
  end

  // A request starts only with the report slot free, so no report is lost
  // and the start does not wait for the access decode.
  assign first = step_q == 3'd0;
  assign fire = rq_valid_q && (credit_q[rq_vc_q] != {NK_CREDIT_W{1'b0}}) && !(first && rep_valid_q);
  assign act = fire && first;
  assign rq_done = fire && (step_q == flits - 3'd1);
  assign rq_free = !rq_valid_q || rq_done;

  always @(*) begin
    payload = {NK_PAYLOAD_W{1'b0}};
    if (first) begin
      payload[NK_H_OP_LSB+:NK_H_OP_W]         = is_write ? NK_RSP_ACK : NK_RSP_DATA;
      payload[NK_H_SIZE_LSB+:NK_H_SIZE_W]     = rq_size;
      payload[NK_H_PART_LSB+:NK_PART_W]       = rq_part;
      payload[NK_H_TAG_LSB+:NK_H_TAG_W]       = rq_tag;
      payload[NK_H_SRCX_LSB+:NK_NODE_X_W]     = NK_X_EAST;
      payload[NK_H_SRCY_LSB+:NK_NODE_Y_W]     = NK_Y_PART;
      payload[NK_H_STATUS_LSB+:NK_H_STATUS_W] = NK_ST_OK;
      if (flits == 3'd1) begin
        payload[NK_H_DATA_LSB+:NK_WORD_W] = rdata;
      end
    end
    if (flits == 3'd1) begin
      ftype = NK_FT_SINGLE;
    end else if (first) begin
      ftype = NK_FT_HEAD;
    end else if (step_q == flits - 3'd1) begin
      ftype = NK_FT_TAIL;
    end else begin
      ftype = NK_FT_BODY;
    end
    flit                                 = {NK_FLIT_W{1'b0}};
    flit[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W] = payload;
    flit[NK_F_TYPE_LSB+:NK_F_TYPE_W]     = ftype;
    flit[NK_F_VNET]                      = NK_VNET_RSP;
    flit[NK_F_VC]                        = rq_vc_q;
    flit[NK_F_DSTX_LSB+:NK_NODE_X_W]     = rq_srcx;
    flit[NK_F_DSTY_LSB+:NK_NODE_Y_W]     = rq_srcy;
  end

  reg                 out_valid_q;
  reg [NK_FLIT_W-1:0] out_flit_q;

  always @(posedge clk_i or negedge rst_ni) begin : response_regs
    integer n;
    if (!rst_ni) begin
      step_q       <= 3'd0;
      out_valid_q  <= 1'b0;
      rep_valid_q  <= 1'b0;
      hist_rdptr_q <= 32'd0;
      for (n = 0; n < VCS; n = n + 1) begin
        credit_q[n] <= NK_VC_DEPTH[NK_CREDIT_W-1:0];
      end
    end else begin
      out_valid_q <= fire;
      if (rq_done) begin
        step_q <= 3'd0;
      end else if (fire) begin
        step_q <= step_q + 3'd1;
      end
      if (act && !allowed) begin
        rep_valid_q <= 1'b1;
      end else if (rep_ready_i) begin
        rep_valid_q <= 1'b0;
      end
      if (act && allowed && is_write && sel_rdptr) begin
        hist_rdptr_q <= rq_wword;
      end
      for (n = 0; n < VCS; n = n + 1) begin
        if (out_credit_valid_i && out_credit_vc_i == {NK_VNET_RSP, n[0]}) begin
          if (!(fire && rq_vc_q == n[0])) begin
            credit_q[n] <= credit_q[n] + 1'b1;
          end
        end else if (fire && rq_vc_q == n[0]) begin
          credit_q[n] <= credit_q[n] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (fire) begin
      out_flit_q <= flit;
    end
    if (act && !allowed) begin
      rep_op_q   <= rq_op;
      rep_node_q <= {rq_srcy, rq_srcx};
      rep_part_q <= rq_part;
      rep_addr_q <= rq_addr;
    end
  end

  // ---------------------------------------------------------------- side effects
  wire wr_act;

  assign wr_act = act && allowed && is_write;

  assign cmp_we_o = wr_act && sel_cmp;
  assign cmp_hart_o = cmp_hart;
  assign cmp_half_o = size8 ? 2'b11 : (rq_addr[2] ? 2'b10 : 2'b01);
  assign cmp_data_o = rq_wdata;
  assign msip_we_o = wr_act && sel_msip;
  assign msip_hart_o = msip_hart;
  assign msip_data_o = rq_wword[0];
  assign arrive_o = wr_act && sel_arrive;
  assign arrive_group_o = group;
  assign arrive_hart_o = hart;
  assign safe_clear_o   = (wr_act && sel_clear) ? rq_wword[NK_IRQ_SRCS-1:1] :
                                                  {(NK_IRQ_SRCS - 1) {1'b0}};
  assign hist_rdptr_o = hist_rdptr_q;

  assign out_flit_valid_o = out_valid_q;
  assign out_flit_o = out_flit_q;
  assign rep_valid_o = rep_valid_q;
  assign rep_kind_o = NK_ERR_HART_REG;
  assign rep_op_o = rep_op_q;
  assign rep_node_o = rep_node_q;
  assign rep_part_o = rep_part_q;
  assign rep_addr_o = rep_addr_q;

endmodule
