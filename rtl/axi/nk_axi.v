// ============================================================================
// nk_axi.v : AXI4 master to DRAM with four mesh ports
// ============================================================================

module nk_axi (
    clk_i,
    rst_ni,
    cfg_i,
    in_flit_valid_i,
    in_flit_i,
    in_credit_valid_o,
    in_credit_vc_o,
    out_flit_valid_o,
    out_flit_o,
    out_credit_valid_i,
    out_credit_vc_i,
    m_axi_awid_o,
    m_axi_awaddr_o,
    m_axi_awlen_o,
    m_axi_awsize_o,
    m_axi_awburst_o,
    m_axi_awlock_o,
    m_axi_awcache_o,
    m_axi_awprot_o,
    m_axi_awqos_o,
    m_axi_awvalid_o,
    m_axi_awready_i,
    m_axi_wdata_o,
    m_axi_wstrb_o,
    m_axi_wlast_o,
    m_axi_wvalid_o,
    m_axi_wready_i,
    m_axi_bid_i,
    m_axi_bresp_i,
    m_axi_bvalid_i,
    m_axi_bready_o,
    m_axi_arid_o,
    m_axi_araddr_o,
    m_axi_arlen_o,
    m_axi_arsize_o,
    m_axi_arburst_o,
    m_axi_arlock_o,
    m_axi_arcache_o,
    m_axi_arprot_o,
    m_axi_arqos_o,
    m_axi_arvalid_o,
    m_axi_arready_i,
    m_axi_rid_i,
    m_axi_rdata_i,
    m_axi_rresp_i,
    m_axi_rlast_i,
    m_axi_rvalid_i,
    m_axi_rready_o,
    err_valid_o,
    err_ready_i,
    err_kind_o,
    err_op_o,
    err_node_o,
    err_part_o,
    err_addr_o,
    busy_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam ROWS = NK_MESH_DIM;
  localparam VCS = NK_VCS_PER_VNET;
  localparam SRCS = ROWS * VCS;
  localparam IDS = 64;
  localparam ID_W = 6;
  localparam BEAT_W = 256;
  localparam STRB_W = 32;
  localparam RD_ADDR_W = ID_W + 1;
  localparam HASH_W = 12;
  localparam BLK_W = NK_PADDR_W - NK_BLOCK_LSB;
  localparam WIN_PART_W = NK_WINDOWS * NK_CFG_WIN_W;
  localparam WIN_ALL_W = NK_PARTS * WIN_PART_W;
  localparam WORD_SEL_W = NK_BLOCK_LSB - 3;
  localparam SRC_W = 3;
  localparam SLOT_W = 3;
  localparam ENTRY_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam [1:0] AXI_RESP_ERR = 2'b10;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire [ROWS-1:0] in_flit_valid_i;
  input wire [ROWS*NK_FLIT_W-1:0] in_flit_i;
  output wire [ROWS-1:0] in_credit_valid_o;
  output wire [ROWS*NK_VCID_W-1:0] in_credit_vc_o;
  output wire [ROWS-1:0] out_flit_valid_o;
  output wire [ROWS*NK_FLIT_W-1:0] out_flit_o;
  input wire [ROWS-1:0] out_credit_valid_i;
  input wire [ROWS*NK_VCID_W-1:0] out_credit_vc_i;
  output wire [ID_W-1:0] m_axi_awid_o;
  output wire [NK_PADDR_W-1:0] m_axi_awaddr_o;
  output wire [7:0] m_axi_awlen_o;
  output wire [2:0] m_axi_awsize_o;
  output wire [1:0] m_axi_awburst_o;
  output wire m_axi_awlock_o;
  output wire [3:0] m_axi_awcache_o;
  output wire [2:0] m_axi_awprot_o;
  output wire [3:0] m_axi_awqos_o;
  output wire m_axi_awvalid_o;
  input wire m_axi_awready_i;
  output wire [BEAT_W-1:0] m_axi_wdata_o;
  output wire [STRB_W-1:0] m_axi_wstrb_o;
  output wire m_axi_wlast_o;
  output wire m_axi_wvalid_o;
  input wire m_axi_wready_i;
  input wire [ID_W-1:0] m_axi_bid_i;
  input wire [1:0] m_axi_bresp_i;
  input wire m_axi_bvalid_i;
  output wire m_axi_bready_o;
  output wire [ID_W-1:0] m_axi_arid_o;
  output wire [NK_PADDR_W-1:0] m_axi_araddr_o;
  output wire [7:0] m_axi_arlen_o;
  output wire [2:0] m_axi_arsize_o;
  output wire [1:0] m_axi_arburst_o;
  output wire m_axi_arlock_o;
  output wire [3:0] m_axi_arcache_o;
  output wire [2:0] m_axi_arprot_o;
  output wire [3:0] m_axi_arqos_o;
  output wire m_axi_arvalid_o;
  input wire m_axi_arready_i;
  input wire [ID_W-1:0] m_axi_rid_i;
  input wire [BEAT_W-1:0] m_axi_rdata_i;
  input wire [1:0] m_axi_rresp_i;
  input wire m_axi_rlast_i;
  input wire m_axi_rvalid_i;
  output wire m_axi_rready_o;
  output wire err_valid_o;
  input wire err_ready_i;
  output wire [NK_ERR_KIND_W-1:0] err_kind_o;
  output wire [NK_OP_W-1:0] err_op_o;
  output wire [NK_NODE_W-1:0] err_node_o;
  output wire [NK_PART_W-1:0] err_part_o;
  output wire [NK_PADDR_W-1:0] err_addr_o;
  output wire [NK_PARTS-1:0] busy_o;


  // ==========================================================================

  // ==========================================================================
  // Configuration
  // ==========================================================================

  reg  [           WIN_ALL_W-1:0] cfg_win_q;
  reg  [NK_PARTS*NK_WEIGHT_W-1:0] cfg_weight_q;
  reg  [ NK_PARTS*NK_QUOTA_W-1:0] cfg_quota_q;
  wire                            unused_cfg;

  always @(posedge clk_i or negedge rst_ni) begin : cfg_regs
    integer p;
    if (!rst_ni) begin
      cfg_win_q <= {WIN_ALL_W{1'b0}};
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        cfg_weight_q[p*NK_WEIGHT_W+:NK_WEIGHT_W] <= NK_RST_WEIGHT;
        cfg_quota_q[p*NK_QUOTA_W+:NK_QUOTA_W]    <= NK_RST_QUOTA;
      end
    end else begin
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        cfg_win_q[p*WIN_PART_W+:WIN_PART_W] <= cfg_i[p*NK_CFG_PART_W+NK_CFG_P_WIN_LSB+:WIN_PART_W];
        cfg_weight_q[p*NK_WEIGHT_W+:NK_WEIGHT_W] <=
            cfg_i[p*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W];
        cfg_quota_q[p*NK_QUOTA_W+:NK_QUOTA_W] <= cfg_i[p*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W];
      end
    end
  end

  // Rates, bursts, VC levels and the tile table are for the tiles only.
  assign unused_cfg = ^{cfg_i[NK_CFG_W-1:NK_CFG_TILE_PART_LSB],
                        cfg_i[3*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:NK_CFG_P_QUOTA_LSB-NK_CFG_P_MRATE_LSB],
                        cfg_i[2*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:NK_CFG_P_QUOTA_LSB-NK_CFG_P_MRATE_LSB],
                        cfg_i[1*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:NK_CFG_P_QUOTA_LSB-NK_CFG_P_MRATE_LSB],
                        cfg_i[0*NK_CFG_PART_W+NK_CFG_P_MRATE_LSB+:NK_CFG_P_QUOTA_LSB-NK_CFG_P_MRATE_LSB],
                        cfg_i[3*NK_CFG_PART_W+NK_CFG_P_VC],
                        cfg_i[2*NK_CFG_PART_W+NK_CFG_P_VC],
                        cfg_i[1*NK_CFG_PART_W+NK_CFG_P_VC],
                        cfg_i[0*NK_CFG_PART_W+NK_CFG_P_VC]};

  // ==========================================================================
  // ID context and in-flight blocks
  // ==========================================================================

  // The static fields are written once at issue, through one clock gate per
  // ID. The packetizers read the fields of a response, and the report
  // register reads the rest when it takes a report.
  localparam CTX_W = NK_NODE_Y_W + NK_NODE_X_W + NK_TAG_W + 1 + NK_PART_W + NK_OP_W + 1 +
                     NK_SIZE_W + NK_BLOCK_LSB + BLK_W + HASH_W;

  wire [      NK_NODE_Y_W-1:0] ctx_row     [0:IDS-1];
  wire [      NK_NODE_X_W-1:0] ctx_srcx    [0:IDS-1];
  wire [         NK_TAG_W-1:0] ctx_tag     [0:IDS-1];
  wire                         ctx_vc      [0:IDS-1];
  wire [        NK_PART_W-1:0] ctx_part    [0:IDS-1];
  wire [          NK_OP_W-1:0] ctx_op      [0:IDS-1];
  wire                         ctx_write   [0:IDS-1];
  wire [        NK_SIZE_W-1:0] ctx_size    [0:IDS-1];
  wire [     NK_BLOCK_LSB-1:0] ctx_lo      [0:IDS-1];
  wire [            BLK_W-1:0] ctx_block   [0:IDS-1];
  wire [           HASH_W-1:0] ctx_hash    [0:IDS-1];
  reg  [      NK_STATUS_W-1:0] ctx_status_q[0:IDS-1];
  reg                          ctx_beat_q  [0:IDS-1];
  reg  [              IDS-1:0] cam_valid_q;
  reg  [              IDS-1:0] cam_valid_d;
  reg  [              IDS-1:0] done_q;
  reg  [              IDS-1:0] done_d;
  wire [       IDS*HASH_W-1:0] cam_hash;
  wire [              IDS-1:0] cam_write;
  wire [           HASH_W-1:0] iss_hash;
  wire [            CTX_W-1:0] ctx_in;


  // ==========================================================================
  // Mesh ports
  // ==========================================================================

  wire [         NK_PARTS-1:0] room;
  wire [             ROWS-1:0] offer_valid;
  wire [     ROWS*ENTRY_W-1:0] offer;
  wire [             ROWS-1:0] offer_vc;
  wire [             ROWS-1:0] offer_take;
  wire [      ROWS*SLOT_W-1:0] take_slot;
  wire [             ROWS-1:0] body_valid;
  wire [             ROWS-1:0] body_ready;
  wire [      ROWS*SLOT_W-1:0] body_slot;
  wire [           ROWS*2-1:0] body_lane;
  wire [             ROWS-1:0] body_tail;
  wire [ROWS*NK_PAYLOAD_W-1:0] body;
  wire [    ROWS*NK_PARTS-1:0] head_busy;

  wire [             ROWS-1:0] take;
  wire [        ROWS*ID_W-1:0] take_id;
  wire [             ROWS-1:0] free;
  wire [        ROWS*ID_W-1:0] free_id;
  wire [   ROWS*NK_PART_W-1:0] free_part;
  wire [ ROWS*NK_NODE_X_W-1:0] free_srcx;
  wire [ ROWS*NK_STATUS_W-1:0] free_status;
  wire [             ROWS-1:0] rd_req;
  wire [   ROWS*RD_ADDR_W-1:0] rd_addr;
  wire [             ROWS-1:0] rd_gnt;
  wire [           BEAT_W-1:0] rd_data;
  wire [             ROWS-1:0] rep_valid;
  reg  [             ROWS-1:0] rep_ready;

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_port
      reg  [ IDS-1:0] done_row;
      wire [ID_W-1:0] tid;

      assign tid = take_id[r*ID_W+:ID_W];

      always @(*) begin : done_split
        integer i;
        for (i = 0; i < IDS; i = i + 1) begin
          done_row[i] = done_q[i] && (ctx_row[i] == r);
        end
      end

      nk_axi_port #(
          .ROW(r)
      ) u_port (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .in_flit_valid_i   (in_flit_valid_i[r]),
          .in_flit_i         (in_flit_i[r*NK_FLIT_W+:NK_FLIT_W]),
          .in_credit_valid_o (in_credit_valid_o[r]),
          .in_credit_vc_o    (in_credit_vc_o[r*NK_VCID_W+:NK_VCID_W]),
          .out_flit_valid_o  (out_flit_valid_o[r]),
          .out_flit_o        (out_flit_o[r*NK_FLIT_W+:NK_FLIT_W]),
          .out_credit_valid_i(out_credit_valid_i[r]),
          .out_credit_vc_i   (out_credit_vc_i[r*NK_VCID_W+:NK_VCID_W]),
          .room_i            (room),
          .offer_valid_o     (offer_valid[r]),
          .offer_o           (offer[r*ENTRY_W+:ENTRY_W]),
          .offer_vc_o        (offer_vc[r]),
          .take_i            (offer_take[r]),
          .take_slot_i       (take_slot[r*SLOT_W+:SLOT_W]),
          .body_valid_o      (body_valid[r]),
          .body_ready_i      (body_ready[r]),
          .body_slot_o       (body_slot[r*SLOT_W+:SLOT_W]),
          .body_lane_o       (body_lane[r*2+:2]),
          .body_tail_o       (body_tail[r]),
          .body_o            (body[r*NK_PAYLOAD_W+:NK_PAYLOAD_W]),
          .busy_o            (head_busy[r*NK_PARTS+:NK_PARTS]),
          .done_i            (done_row),
          .take_o            (take[r]),
          .take_id_o         (take_id[r*ID_W+:ID_W]),
          .ctx_write_i       (ctx_write[tid]),
          .ctx_size_i        (ctx_size[tid]),
          .ctx_part_i        (ctx_part[tid]),
          .ctx_tag_i         (ctx_tag[tid]),
          .ctx_srcx_i        (ctx_srcx[tid]),
          .ctx_vc_i          (ctx_vc[tid]),
          .ctx_word_i        (ctx_lo[tid][NK_BLOCK_LSB-1:3]),
          .ctx_status_i      (ctx_status_q[tid]),
          .rd_req_o          (rd_req[r]),
          .rd_addr_o         (rd_addr[r*RD_ADDR_W+:RD_ADDR_W]),
          .rd_gnt_i          (rd_gnt[r]),
          .rd_data_i         (rd_data),
          .free_o            (free[r]),
          .free_id_o         (free_id[r*ID_W+:ID_W]),
          .free_part_o       (free_part[r*NK_PART_W+:NK_PART_W]),
          .free_srcx_o       (free_srcx[r*NK_NODE_X_W+:NK_NODE_X_W]),
          .free_status_o     (free_status[r*NK_STATUS_W+:NK_STATUS_W]),
          .rep_valid_o       (rep_valid[r]),
          .rep_ready_i       (rep_ready[r])
      );
    end
  endgenerate

  // ==========================================================================
  // Partition queues and issue
  // ==========================================================================

  wire                      pool_avail;
  wire [          ID_W-1:0] pool_id;
  wire [      NK_PARTS-1:0] quota_ok;
  wire [      NK_PARTS-1:0] ids_held;
  wire                      ar_ready;
  wire                      aw_ready;
  wire                      wq_ready;
  wire                      iss_fire;
  wire                      iss_axi;
  wire [     NK_PART_W-1:0] iss_pick;
  wire [       NK_OP_W-1:0] iss_op;
  wire [     NK_SIZE_W-1:0] iss_size;
  wire [      NK_TAG_W-1:0] iss_tag;
  wire [   NK_NODE_X_W-1:0] iss_srcx;
  wire [         SRC_W-1:0] iss_src;
  wire [    NK_PADDR_W-1:0] iss_addr;
  wire                      iss_blocked;
  wire                      iss_write;
  wire                      iss_long;
  wire                      iss_fetch;
  wire [NK_BLOCK_BYTES-1:0] iss_mask;
  wire [    NK_BLOCK_W-1:0] iss_data;
  wire [      NK_PARTS-1:0] queued;
  wire [         BLK_W-1:0] iss_block;

  nk_axi_queue u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .win_i           (cfg_win_q),
      .weight_i        (cfg_weight_q),
      .room_o          (room),
      .offer_valid_i   (offer_valid),
      .offer_i         (offer),
      .offer_vc_i      (offer_vc),
      .take_o          (offer_take),
      .take_slot_o     (take_slot),
      .body_valid_i    (body_valid),
      .body_ready_o    (body_ready),
      .body_slot_i     (body_slot),
      .body_lane_i     (body_lane),
      .body_tail_i     (body_tail),
      .body_i          (body),
      .cam_valid_i     (cam_valid_q),
      .cam_valid_next_i(cam_valid_d),
      .cam_hash_i      (cam_hash),
      .cam_write_i     (cam_write),
      .pool_avail_i    (pool_avail),
      .pool_id_i       (pool_id),
      .quota_ok_i      (quota_ok),
      .ar_ready_i      (ar_ready),
      .aw_ready_i      (aw_ready),
      .wq_ready_i      (wq_ready),
      .iss_fire_o      (iss_fire),
      .iss_axi_o       (iss_axi),
      .iss_part_o      (iss_pick),
      .iss_op_o        (iss_op),
      .iss_size_o      (iss_size),
      .iss_tag_o       (iss_tag),
      .iss_srcx_o      (iss_srcx),
      .iss_src_o       (iss_src),
      .iss_addr_o      (iss_addr),
      .iss_hash_o      (iss_hash),
      .iss_blocked_o   (iss_blocked),
      .iss_write_o     (iss_write),
      .iss_long_o      (iss_long),
      .iss_fetch_o     (iss_fetch),
      .iss_mask_o      (iss_mask),
      .iss_data_o      (iss_data),
      .queued_o        (queued)
  );

  assign iss_block = iss_addr[NK_PADDR_W-1:NK_BLOCK_LSB];

  nk_axi_idpool u_idpool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .quota_i     (cfg_quota_q),
      .alloc_i     (iss_fire),
      .alloc_part_i(iss_pick),
      .free_i      (free),
      .free_id_i   (free_id),
      .free_part_i (free_part),
      .avail_o     (pool_avail),
      .id_o        (pool_id),
      .quota_ok_o  (quota_ok),
      .held_o      (ids_held)
  );

  nk_axi_chan u_chan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .iss_axi_i      (iss_axi),
      .iss_write_i    (iss_write),
      .iss_long_i     (iss_long),
      .iss_fetch_i    (iss_fetch),
      .iss_id_i       (pool_id),
      .iss_addr_i     (iss_addr),
      .iss_mask_i     (iss_mask),
      .iss_data_i     (iss_data),
      .ar_ready_o     (ar_ready),
      .aw_ready_o     (aw_ready),
      .wq_ready_o     (wq_ready),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awqos_o  (m_axi_awqos_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o (m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o (m_axi_arprot_o),
      .m_axi_arqos_o  (m_axi_arqos_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i)
  );

  // ==========================================================================
  // Response capture
  // ==========================================================================

  reg              r_valid_q;
  reg [  ID_W-1:0] r_id_q;
  reg [BEAT_W-1:0] r_data_q;
  reg              r_err_q;
  reg              r_last_q;
  reg              b_valid_q;
  reg [  ID_W-1:0] b_id_q;
  reg              b_err_q;
  reg              resp_ready_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q    <= 1'b0;
      b_valid_q    <= 1'b0;
      resp_ready_q <= 1'b0;
    end else begin
      resp_ready_q <= 1'b1;
      r_valid_q    <= m_axi_rvalid_i && resp_ready_q;
      b_valid_q    <= m_axi_bvalid_i && resp_ready_q;
    end
  end

  always @(posedge clk_i) begin
    r_id_q   <= m_axi_rid_i;
    r_data_q <= m_axi_rdata_i;
    r_err_q  <= m_axi_rresp_i >= AXI_RESP_ERR;
    r_last_q <= m_axi_rlast_i;
    b_id_q   <= m_axi_bid_i;
    b_err_q  <= m_axi_bresp_i >= AXI_RESP_ERR;
  end

  assign m_axi_rready_o = resp_ready_q;
  assign m_axi_bready_o = resp_ready_q;

  wire r_done;
  wire b_done;

  assign r_done = r_valid_q && r_last_q;
  assign b_done = b_valid_q;

  nk_axi_rdbuf u_rdbuf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(r_valid_q),
      .wr_addr_i ({r_id_q, ctx_beat_q[r_id_q]}),
      .wr_data_i (r_data_q),
      .rd_req_i  (rd_req),
      .rd_addr_i (rd_addr),
      .rd_gnt_o  (rd_gnt),
      .rd_data_o (rd_data)
  );

  // ==========================================================================
  // Context, block and completion state
  // ==========================================================================

  always @(*) begin : completion
    integer k;
    cam_valid_d = cam_valid_q;
    if (r_done) begin
      cam_valid_d[r_id_q] = 1'b0;
    end
    if (b_done) begin
      cam_valid_d[b_id_q] = 1'b0;
    end
    if (iss_axi) begin
      cam_valid_d[pool_id] = 1'b1;
    end

    done_d = done_q;
    for (k = 0; k < ROWS; k = k + 1) begin
      if (take[k]) begin
        done_d[take_id[k*ID_W+:ID_W]] = 1'b0;
      end
    end
    if (r_done) begin
      done_d[r_id_q] = 1'b1;
    end
    if (b_done) begin
      done_d[b_id_q] = 1'b1;
    end
    if (iss_fire && iss_blocked) begin
      done_d[pool_id] = 1'b1;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cam_valid_q <= {IDS{1'b0}};
      done_q      <= {IDS{1'b0}};
    end else begin
      cam_valid_q <= cam_valid_d;
      done_q      <= done_d;
    end
  end

  assign ctx_in = {
    iss_src[SRC_W-1:1],
    iss_srcx,
    iss_tag,
    iss_src[0],
    iss_pick,
    iss_op,
    iss_write,
    iss_size,
    iss_addr[NK_BLOCK_LSB-1:0],
    iss_block,
    iss_hash
  };

  genvar g;
  generate
    for (g = 0; g < IDS; g = g + 1) begin : g_ctx
      localparam [ID_W-1:0] ID = g;
      wire             clk_ctx;
      reg  [CTX_W-1:0] ctx_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (iss_fire && (pool_id == ID)),
          .clk_o(clk_ctx)
      );

      always @(posedge clk_ctx) begin
        ctx_q <= ctx_in;
      end

      assign {ctx_row[g], ctx_srcx[g], ctx_tag[g], ctx_vc[g], ctx_part[g], ctx_op[g], ctx_write[g],
              ctx_size[g], ctx_lo[g], ctx_block[g], ctx_hash[g]} = ctx_q;
      assign cam_hash[g*HASH_W+:HASH_W] = ctx_hash[g];
      assign cam_write[g] = ctx_write[g];
    end
  endgenerate

  always @(posedge clk_i) begin
    if (iss_fire) begin
      ctx_beat_q[pool_id]   <= 1'b0;
      ctx_status_q[pool_id] <= iss_blocked ? NK_ST_ACCESS : NK_ST_OK;
    end
    if (r_valid_q) begin
      ctx_beat_q[r_id_q] <= !ctx_beat_q[r_id_q];
      if (r_err_q) begin
        ctx_status_q[r_id_q] <= NK_ST_BUS;
      end
    end
    if (b_valid_q && b_err_q) begin
      ctx_status_q[b_id_q] <= NK_ST_BUS;
    end
  end

  // ==========================================================================
  // Error reports
  // ==========================================================================

  // A packetizer holds the last flit of an error response until its report
  // is taken, so the ID and its context stay put while the report waits.
  reg                      err_valid_q;
  reg  [NK_ERR_KIND_W-1:0] err_kind_q;
  reg  [      NK_OP_W-1:0] err_op_q;
  reg  [    NK_NODE_W-1:0] err_node_q;
  reg  [    NK_PART_W-1:0] err_part_q;
  reg  [   NK_PADDR_W-1:0] err_addr_q;
  reg  [              1:0] rep_ptr_q;
  reg  [              1:0] rep_pick;
  reg                      rep_any;
  reg  [              1:0] rep_c;
  wire [         ID_W-1:0] rep_id;

  always @(*) begin : report_arb
    integer k;
    rep_any  = 1'b0;
    rep_pick = 2'd0;
    for (k = 0; k < ROWS; k = k + 1) begin
      rep_c = rep_ptr_q + k[1:0];
      if (!rep_any && rep_valid[rep_c]) begin
        rep_any  = 1'b1;
        rep_pick = rep_c;
      end
    end
    rep_ready           = {ROWS{1'b0}};
    rep_ready[rep_pick] = rep_any && !err_valid_q;
  end

  assign rep_id = free_id[rep_pick*ID_W+:ID_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      rep_ptr_q   <= 2'd0;
    end else if (err_valid_q) begin
      if (err_ready_i) begin
        err_valid_q <= 1'b0;
      end
    end else if (rep_any) begin
      err_valid_q <= 1'b1;
      rep_ptr_q   <= rep_pick + 2'd1;
    end
  end

  always @(posedge clk_i) begin
    if (!err_valid_q && rep_any) begin
      err_kind_q <= (free_status[rep_pick*NK_STATUS_W+:NK_STATUS_W] == NK_ST_ACCESS) ?
                    NK_ERR_WINDOW : NK_ERR_BUS;
      err_op_q <= ctx_op[rep_id];
      err_node_q <= {rep_pick, free_srcx[rep_pick*NK_NODE_X_W+:NK_NODE_X_W]};
      err_part_q <= free_part[rep_pick*NK_PART_W+:NK_PART_W];
      err_addr_q <= {ctx_block[rep_id], ctx_lo[rep_id]};
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_kind_o  = err_kind_q;
  assign err_op_o    = err_op_q;
  assign err_node_o  = err_node_q;
  assign err_part_o  = err_part_q;
  assign err_addr_o  = err_addr_q;

  // ==========================================================================
  // Busy per partition
  // ==========================================================================

  reg [NK_PARTS-1:0] busy_q;
  reg [NK_PARTS-1:0] busy_d;

  always @(*) begin : busy_collect
    integer k;
    busy_d = ids_held | queued;
    for (k = 0; k < ROWS; k = k + 1) begin
      busy_d = busy_d | head_busy[k*NK_PARTS+:NK_PARTS];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= {NK_PARTS{1'b0}};
    end else begin
      busy_q <= busy_d;
    end
  end

  assign busy_o = busy_q;

endmodule
