// ============================================================================
// nk_lhm_ep.v : mesh endpoint of the lane health monitor
// ============================================================================

module nk_lhm_ep (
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
    part_i,
    vc_i,
    rate_i,
    burst_i,
    rate_en_i,
    rq_valid_i,
    rq_ready_o,
    rq_addr_i,
    rq_dstx_i,
    rq_dsty_i,
    rq_tag_i,
    rq_data_i,
    rs_valid_o,
    rs_tag_o,
    rs_ok_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"
  `include "nk_lhm.vh"

  localparam VCS = NK_VCS_PER_VNET;
  localparam ENTRY_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam BUCKET_W = NK_BURST_W + NK_RATE_FRAC;
  localparam TW = NK_LHM_TAG_W;
  localparam EJ_COUNT_W = 3;

  // Two request flits and the ACK
  localparam [BUCKET_W:0] COST = 3 << NK_RATE_FRAC;
  localparam [15:0] MASK_16 = 16'hffff;

  input wire clk_i;
  input wire rst_ni;
  input wire in_flit_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  output wire in_credit_valid_o;
  output wire [NK_VCID_W-1:0] in_credit_vc_o;
  output reg out_flit_valid_o;
  output reg [NK_FLIT_W-1:0] out_flit_o;
  input wire out_credit_valid_i;
  input wire [NK_VCID_W-1:0] out_credit_vc_i;
  input wire [NK_PART_W-1:0] part_i;
  input wire vc_i;
  input wire [NK_RATE_W-1:0] rate_i;
  input wire [NK_BURST_W-1:0] burst_i;
  input wire rate_en_i;
  input wire rq_valid_i;
  output wire rq_ready_o;
  input wire [NK_PADDR_W-1:0] rq_addr_i;
  input wire [NK_NODE_X_W-1:0] rq_dstx_i;
  input wire [NK_NODE_Y_W-1:0] rq_dsty_i;
  input wire [TW-1:0] rq_tag_i;
  input wire [NK_HE_W-1:0] rq_data_i;
  output reg rs_valid_o;
  output reg [TW-1:0] rs_tag_o;
  output reg rs_ok_o;

  // ==========================================================================
  // Request side
  // ==========================================================================

  reg [NK_CREDIT_W-1:0] credit_q    [0:VCS-1];
  reg [     BUCKET_W:0] bucket_q;
  reg                   tail_q;
  reg                   tail_vc_q;
  reg [NK_NODE_X_W-1:0] tail_dstx_q;
  reg [NK_NODE_Y_W-1:0] tail_dsty_q;
  reg [    NK_HE_W-1:0] tail_data_q;

  // A credit on the link counts in the cycle it arrives, as in the routers.
  function automatic has_credit;
    input [NK_CREDIT_W-1:0] count;
    input vc;
    input credit_valid;
    input [NK_VCID_W-1:0] credit_vc;
    begin
      has_credit = (count != {NK_CREDIT_W{1'b0}}) || (credit_valid && (credit_vc == {NK_VNET_REQ, vc}));
    end
  endfunction

  wire tokens_ok = !rate_en_i || (bucket_q >= COST);
  wire head_credit = has_credit(credit_q[vc_i], vc_i, out_credit_valid_i, out_credit_vc_i);
  wire tail_credit = has_credit(
      credit_q[tail_vc_q], tail_vc_q, out_credit_valid_i, out_credit_vc_i
  );
  wire send_tail = tail_q && tail_credit;
  wire take = rq_valid_i && rq_ready_o;
  wire spend = take || send_tail;
  wire spend_vc = tail_q ? tail_vc_q : vc_i;

  assign rq_ready_o = !tail_q && head_credit && tokens_ok;

  // ---------------------------------------------------------------- flits
  reg [NK_PAYLOAD_W-1:0] header;
  reg [   NK_FLIT_W-1:0] flit;

  always @(*) begin
    header                             = {NK_PAYLOAD_W{1'b0}};
    header[NK_H_OP_LSB+:NK_H_OP_W]     = NK_OP_WRITE;
    header[NK_H_SIZE_LSB+:NK_H_SIZE_W] = NK_SZ_16;
    header[NK_H_PART_LSB+:NK_PART_W]   = part_i;
    header[NK_H_TAG_LSB+:TW]           = rq_tag_i;
    header[NK_H_SRCX_LSB+:NK_NODE_X_W] = NK_X_EAST;
    header[NK_H_SRCY_LSB+:NK_NODE_Y_W] = NK_Y_LHM;
    header[NK_H_ADDR_LSB+:NK_PADDR_W]  = rq_addr_i;
    header[NK_H_DATA_LSB+:16]          = MASK_16;

    flit                               = {NK_FLIT_W{1'b0}};
    flit[NK_F_VNET]                    = NK_VNET_REQ;
    if (tail_q) begin
      flit[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W] = tail_data_q;
      flit[NK_F_TYPE_LSB+:NK_F_TYPE_W]     = NK_FT_TAIL;
      flit[NK_F_VC]                        = tail_vc_q;
      flit[NK_F_DSTX_LSB+:NK_NODE_X_W]     = tail_dstx_q;
      flit[NK_F_DSTY_LSB+:NK_NODE_Y_W]     = tail_dsty_q;
    end else begin
      flit[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W] = header;
      flit[NK_F_TYPE_LSB+:NK_F_TYPE_W]     = NK_FT_HEAD;
      flit[NK_F_VC]                        = vc_i;
      flit[NK_F_DSTX_LSB+:NK_NODE_X_W]     = rq_dstx_i;
      flit[NK_F_DSTY_LSB+:NK_NODE_Y_W]     = rq_dsty_i;
    end
  end

  // ---------------------------------------------------------------- bucket
  // While a write waits, the bucket may pass MESH_BURST by the write's cost,
  // so a burst below the cost delays the drain and never stops it.
  wire [  BUCKET_W:0] depth = {1'b0, burst_i, {NK_RATE_FRAC{1'b0}}};
  wire [  BUCKET_W:0] limit = rq_valid_i ? depth + COST : depth;
  wire [BUCKET_W+1:0] filled = {1'b0, bucket_q} + {{(BUCKET_W - NK_RATE_W + 2) {1'b0}}, rate_i};
  wire [BUCKET_W+1:0] spent = filled - {1'b0, COST};
  wire [  BUCKET_W:0] keep = (filled > {1'b0, limit}) ? limit : filled[BUCKET_W:0];
  wire [  BUCKET_W:0] left = (spent > {1'b0, depth}) ? depth : spent[BUCKET_W:0];

  always @(posedge clk_i or negedge rst_ni) begin : send_regs
    integer n;
    if (!rst_ni) begin
      tail_q           <= 1'b0;
      tail_vc_q        <= 1'b0;
      out_flit_valid_o <= 1'b0;
      bucket_q         <= {(BUCKET_W + 1) {1'b0}};
      for (n = 0; n < VCS; n = n + 1) begin
        credit_q[n] <= NK_VC_DEPTH[NK_CREDIT_W-1:0];
      end
    end else begin
      out_flit_valid_o <= spend;
      if (take) begin
        tail_q    <= 1'b1;
        tail_vc_q <= vc_i;
      end else if (send_tail) begin
        tail_q <= 1'b0;
      end
      if (!rate_en_i) begin
        bucket_q <= depth;
      end else begin
        bucket_q <= take ? left : keep;
      end
      for (n = 0; n < VCS; n = n + 1) begin
        if (out_credit_valid_i && (out_credit_vc_i == {NK_VNET_REQ, n[0]})) begin
          if (!(spend && (spend_vc == n[0]))) begin
            credit_q[n] <= credit_q[n] + 1'b1;
          end
        end else if (spend && (spend_vc == n[0])) begin
          credit_q[n] <= credit_q[n] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (spend) begin
      out_flit_o <= flit;
    end
    if (take) begin
      tail_data_q <= rq_data_i;
      tail_dstx_q <= rq_dstx_i;
      tail_dsty_q <= rq_dsty_i;
    end
  end

  // ==========================================================================
  // Response side
  // ==========================================================================

  wire [           VCS-1:0] ej_nonempty;
  wire [   VCS*ENTRY_W-1:0] ej_head;
  wire [VCS*EJ_COUNT_W-1:0] ej_count;
  wire [           VCS-1:0] ej_pop;
  reg                       pick_prio_q;

  nk_ep_buf #(
      .VNET(NK_VNET_RSP)
  ) u_ej (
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

  assign ej_nonempty[0] = ej_count[0+:EJ_COUNT_W] != {EJ_COUNT_W{1'b0}};
  assign ej_nonempty[1] = ej_count[EJ_COUNT_W+:EJ_COUNT_W] != {EJ_COUNT_W{1'b0}};

  wire pick_valid = |ej_nonempty;
  wire pick_vc = (ej_nonempty[0] && ej_nonempty[1]) ? pick_prio_q : ej_nonempty[1];
  wire [ENTRY_W-1:0] fl = ej_head[pick_vc*ENTRY_W+:ENTRY_W];
  wire               fl_ack = (fl[NK_F_TYPE_LSB+:NK_F_TYPE_W] == NK_FT_SINGLE) &&
                              (fl[NK_H_OP_LSB+:NK_H_OP_W] == NK_RSP_ACK);
  wire               unused_flit = ^{fl[NK_PAYLOAD_W-1:NK_H_STATUS_LSB+NK_H_STATUS_W],
                                     fl[NK_H_STATUS_LSB-1:NK_H_TAG_LSB+TW], fl[NK_H_TAG_LSB-1:NK_H_OP_W]};

  assign ej_pop[0] = pick_valid && !pick_vc;
  assign ej_pop[1] = pick_valid && pick_vc;

  always @(posedge clk_i or negedge rst_ni) begin : receive_regs
    if (!rst_ni) begin
      pick_prio_q <= 1'b0;
      rs_valid_o  <= 1'b0;
      rs_tag_o    <= {TW{1'b0}};
      rs_ok_o     <= 1'b0;
    end else begin
      if (pick_valid) begin
        pick_prio_q <= !pick_vc;
      end
      rs_valid_o <= pick_valid && fl_ack;
      rs_tag_o   <= fl[NK_H_TAG_LSB+:TW];
      rs_ok_o    <= fl[NK_H_STATUS_LSB+:NK_H_STATUS_W] == NK_ST_OK;
    end
  end

endmodule
