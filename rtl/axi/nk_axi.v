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
  localparam SRC_W = 3;
  localparam IDS = 64;
  localparam ID_W = 6;
  localparam BEAT_W = 256;
  localparam STRB_W = 32;
  localparam RD_ADDR_W = ID_W + 1;
  localparam BLK_W = NK_PADDR_W - NK_BLOCK_LSB;
  localparam WIN_PART_W = NK_WINDOWS * NK_CFG_WIN_W;
  localparam WIN_ALL_W = NK_PARTS * WIN_PART_W;
  localparam DEF_W = 10;

  // ---------------------------------------------------------------- AXI constants
  localparam [2:0] AXI_SIZE_32B = 3'd5;
  localparam [1:0] AXI_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;
  localparam [1:0] AXI_RESP_ERR = 2'b10;

  // ---------------------------------------------------------------- queue entry fields
  localparam Q_DATA_LSB = 0;
  localparam Q_MASK_LSB = Q_DATA_LSB + NK_BLOCK_W;
  localparam Q_ADDR_LSB = Q_MASK_LSB + NK_BLOCK_BYTES;
  localparam Q_OP_LSB = Q_ADDR_LSB + NK_PADDR_W;
  localparam Q_SIZE_LSB = Q_OP_LSB + NK_OP_W;
  localparam Q_TAG_LSB = Q_SIZE_LSB + NK_SIZE_W;
  localparam Q_SRCX_LSB = Q_TAG_LSB + NK_TAG_W;
  localparam Q_ROW_LSB = Q_SRCX_LSB + NK_NODE_X_W;
  localparam Q_VC = Q_ROW_LSB + NK_NODE_Y_W;
  localparam Q_BLOCKED = Q_VC + 1;
  localparam Q_W = Q_BLOCKED + 1;

  // ---------------------------------------------------------------- channel entry fields
  localparam AR_W = ID_W + NK_PADDR_W + 2;
  localparam AW_W = ID_W + NK_PADDR_W + 1;
  localparam WQ_W = 2 * (BEAT_W + STRB_W) + 1;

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
  // Configuration
  // ==========================================================================

  reg [WIN_ALL_W-1:0] cfg_win_q;
  reg [NK_WEIGHT_W-1:0] cfg_weight_q[0:NK_PARTS-1];
  reg [NK_PARTS*NK_QUOTA_W-1:0] cfg_quota_q;
  wire unused_cfg;

  always @(posedge clk_i or negedge rst_ni) begin : cfg_regs
    integer p;
    if (!rst_ni) begin
      cfg_win_q   <= {WIN_ALL_W{1'b0}};
      cfg_quota_q <= {NK_PARTS{NK_RST_QUOTA}};
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        cfg_weight_q[p] <= NK_RST_WEIGHT;
      end
    end else begin
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        cfg_win_q[p*WIN_PART_W+:WIN_PART_W] <= cfg_i[p*NK_CFG_PART_W+NK_CFG_P_WIN_LSB+:WIN_PART_W];
        cfg_weight_q[p] <= cfg_i[p*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W];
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

  reg  [        NK_NODE_Y_W-1:0] ctx_row_q   [0:IDS-1];
  reg  [        NK_NODE_X_W-1:0] ctx_srcx_q  [0:IDS-1];
  reg  [           NK_TAG_W-1:0] ctx_tag_q   [0:IDS-1];
  reg                            ctx_vc_q    [0:IDS-1];
  reg  [          NK_PART_W-1:0] ctx_part_q  [0:IDS-1];
  reg  [            NK_OP_W-1:0] ctx_op_q    [0:IDS-1];
  reg  [          NK_SIZE_W-1:0] ctx_size_q  [0:IDS-1];
  reg  [       NK_BLOCK_LSB-1:0] ctx_lo_q    [0:IDS-1];
  reg  [        NK_STATUS_W-1:0] ctx_status_q[0:IDS-1];
  reg                            ctx_beat_q  [0:IDS-1];
  reg  [              BLK_W-1:0] cam_block_q [0:IDS-1];
  reg  [                IDS-1:0] cam_valid_q;
  reg  [                IDS-1:0] cam_valid_d;
  reg  [                IDS-1:0] done_q;
  reg  [                IDS-1:0] done_d;

  // ==========================================================================
  // Mesh ports
  // ==========================================================================

  wire [               SRCS-1:0] asm_valid;
  wire [               SRCS-1:0] asm_ready;
  wire [       SRCS*NK_OP_W-1:0] asm_op;
  wire [     SRCS*NK_SIZE_W-1:0] asm_size;
  wire [     SRCS*NK_PART_W-1:0] asm_part;
  wire [      SRCS*NK_TAG_W-1:0] asm_tag;
  wire [   SRCS*NK_NODE_X_W-1:0] asm_srcx;
  wire [    SRCS*NK_PADDR_W-1:0] asm_addr;
  wire [SRCS*NK_BLOCK_BYTES-1:0] asm_mask;
  wire [    SRCS*NK_BLOCK_W-1:0] asm_data;
  wire [               SRCS-1:0] asm_blocked;
  wire [      ROWS*NK_PARTS-1:0] asm_busy;

  wire [               ROWS-1:0] take;
  wire [          ROWS*ID_W-1:0] take_id;
  wire [               ROWS-1:0] free;
  wire [          ROWS*ID_W-1:0] free_id;
  reg  [     ROWS*NK_PART_W-1:0] free_part;
  wire [               ROWS-1:0] rd_req;
  wire [     ROWS*RD_ADDR_W-1:0] rd_addr;
  wire [               ROWS-1:0] rd_gnt;
  wire [             BEAT_W-1:0] rd_data;
  wire [               ROWS-1:0] rep_valid;
  reg  [               ROWS-1:0] rep_ready;
  wire [ ROWS*NK_ERR_KIND_W-1:0] rep_kind;
  wire [       ROWS*NK_OP_W-1:0] rep_op;
  wire [     ROWS*NK_NODE_W-1:0] rep_node;
  wire [     ROWS*NK_PART_W-1:0] rep_part;
  wire [    ROWS*NK_PADDR_W-1:0] rep_addr;

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_port
      reg  [ IDS-1:0] done_row;
      wire [ID_W-1:0] tid;

      assign tid = take_id[r*ID_W+:ID_W];

      always @(*) begin : done_split
        integer i;
        for (i = 0; i < IDS; i = i + 1) begin
          done_row[i] = done_q[i] && (ctx_row_q[i] == r);
        end
      end

      nk_axi_port #(
          .ROW(r)
      ) u_port (
          .clk_i             (clk_i),
          .rst_ni            (rst_ni),
          .win_i             (cfg_win_q),
          .in_flit_valid_i   (in_flit_valid_i[r]),
          .in_flit_i         (in_flit_i[r*NK_FLIT_W+:NK_FLIT_W]),
          .in_credit_valid_o (in_credit_valid_o[r]),
          .in_credit_vc_o    (in_credit_vc_o[r*NK_VCID_W+:NK_VCID_W]),
          .out_flit_valid_o  (out_flit_valid_o[r]),
          .out_flit_o        (out_flit_o[r*NK_FLIT_W+:NK_FLIT_W]),
          .out_credit_valid_i(out_credit_valid_i[r]),
          .out_credit_vc_i   (out_credit_vc_i[r*NK_VCID_W+:NK_VCID_W]),
          .asm_valid_o       (asm_valid[r*VCS+:VCS]),
          .asm_ready_i       (asm_ready[r*VCS+:VCS]),
          .asm_op_o          (asm_op[r*VCS*NK_OP_W+:VCS*NK_OP_W]),
          .asm_size_o        (asm_size[r*VCS*NK_SIZE_W+:VCS*NK_SIZE_W]),
          .asm_part_o        (asm_part[r*VCS*NK_PART_W+:VCS*NK_PART_W]),
          .asm_tag_o         (asm_tag[r*VCS*NK_TAG_W+:VCS*NK_TAG_W]),
          .asm_srcx_o        (asm_srcx[r*VCS*NK_NODE_X_W+:VCS*NK_NODE_X_W]),
          .asm_addr_o        (asm_addr[r*VCS*NK_PADDR_W+:VCS*NK_PADDR_W]),
          .asm_mask_o        (asm_mask[r*VCS*NK_BLOCK_BYTES+:VCS*NK_BLOCK_BYTES]),
          .asm_data_o        (asm_data[r*VCS*NK_BLOCK_W+:VCS*NK_BLOCK_W]),
          .asm_blocked_o     (asm_blocked[r*VCS+:VCS]),
          .asm_busy_o        (asm_busy[r*NK_PARTS+:NK_PARTS]),
          .done_i            (done_row),
          .take_o            (take[r]),
          .take_id_o         (take_id[r*ID_W+:ID_W]),
          .ctx_op_i          (ctx_op_q[tid]),
          .ctx_size_i        (ctx_size_q[tid]),
          .ctx_part_i        (ctx_part_q[tid]),
          .ctx_tag_i         (ctx_tag_q[tid]),
          .ctx_srcx_i        (ctx_srcx_q[tid]),
          .ctx_vc_i          (ctx_vc_q[tid]),
          .ctx_addr_i        ({cam_block_q[tid], ctx_lo_q[tid]}),
          .ctx_status_i      (ctx_status_q[tid]),
          .rd_req_o          (rd_req[r]),
          .rd_addr_o         (rd_addr[r*RD_ADDR_W+:RD_ADDR_W]),
          .rd_gnt_i          (rd_gnt[r]),
          .rd_data_i         (rd_data),
          .free_o            (free[r]),
          .free_id_o         (free_id[r*ID_W+:ID_W]),
          .rep_valid_o       (rep_valid[r]),
          .rep_ready_i       (rep_ready[r]),
          .rep_kind_o        (rep_kind[r*NK_ERR_KIND_W+:NK_ERR_KIND_W]),
          .rep_op_o          (rep_op[r*NK_OP_W+:NK_OP_W]),
          .rep_node_o        (rep_node[r*NK_NODE_W+:NK_NODE_W]),
          .rep_part_o        (rep_part[r*NK_PART_W+:NK_PART_W]),
          .rep_addr_o        (rep_addr[r*NK_PADDR_W+:NK_PADDR_W])
      );
    end
  endgenerate

  always @(*) begin : free_lookup
    integer k;
    for (k = 0; k < ROWS; k = k + 1) begin
      free_part[k*NK_PART_W+:NK_PART_W] = ctx_part_q[free_id[k*ID_W+:ID_W]];
    end
  end

  // ==========================================================================
  // Partition queues
  // ==========================================================================

  reg  [   SRC_W-1:0] qi_ptr_q    [0:NK_PARTS-1];
  reg  [   SRC_W-1:0] qi_pick     [0:NK_PARTS-1];
  reg  [NK_PARTS-1:0] qi_any;
  reg  [    SRCS-1:0] qi_req;
  wire [NK_PARTS-1:0] qi_ready;
  wire [NK_PARTS-1:0] qi_push;
  reg  [     Q_W-1:0] qi_entry    [0:NK_PARTS-1];
  reg  [    SRCS-1:0] asm_ready_d;
  reg  [   SRC_W-1:0] qi_cand;

  // Rotating pick among the eight assembly stages holding a request of p
  always @(*) begin : queue_in
    integer i;
    integer p;
    asm_ready_d = {SRCS{1'b0}};
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      for (i = 0; i < SRCS; i = i + 1) begin
        qi_req[i] = asm_valid[i] && (asm_part[i*NK_PART_W+:NK_PART_W] == p[NK_PART_W-1:0]);
      end
      qi_any[p]  = 1'b0;
      qi_pick[p] = {SRC_W{1'b0}};
      for (i = 0; i < SRCS; i = i + 1) begin
        qi_cand = qi_ptr_q[p] + i[SRC_W-1:0];
        if (!qi_any[p] && qi_req[qi_cand]) begin
          qi_any[p]  = 1'b1;
          qi_pick[p] = qi_cand;
        end
      end
      if (qi_any[p] && qi_ready[p]) begin
        asm_ready_d[qi_pick[p]] = 1'b1;
      end
      qi_entry[p] = {Q_W{1'b0}};
      qi_entry[p][Q_DATA_LSB+:NK_BLOCK_W] = asm_data[qi_pick[p]*NK_BLOCK_W+:NK_BLOCK_W];
      qi_entry[p][Q_MASK_LSB+:NK_BLOCK_BYTES] = asm_mask[qi_pick[p]*NK_BLOCK_BYTES+:NK_BLOCK_BYTES];
      qi_entry[p][Q_ADDR_LSB+:NK_PADDR_W] = asm_addr[qi_pick[p]*NK_PADDR_W+:NK_PADDR_W];
      qi_entry[p][Q_OP_LSB+:NK_OP_W] = asm_op[qi_pick[p]*NK_OP_W+:NK_OP_W];
      qi_entry[p][Q_SIZE_LSB+:NK_SIZE_W] = asm_size[qi_pick[p]*NK_SIZE_W+:NK_SIZE_W];
      qi_entry[p][Q_TAG_LSB+:NK_TAG_W] = asm_tag[qi_pick[p]*NK_TAG_W+:NK_TAG_W];
      qi_entry[p][Q_SRCX_LSB+:NK_NODE_X_W] = asm_srcx[qi_pick[p]*NK_NODE_X_W+:NK_NODE_X_W];
      qi_entry[p][Q_ROW_LSB+:NK_NODE_Y_W] = qi_pick[p][SRC_W-1:1];
      qi_entry[p][Q_VC] = qi_pick[p][0];
      qi_entry[p][Q_BLOCKED] = asm_blocked[qi_pick[p]];
    end
  end

  assign asm_ready = asm_ready_d;

  always @(posedge clk_i or negedge rst_ni) begin : queue_ptrs
    integer p;
    if (!rst_ni) begin
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        qi_ptr_q[p] <= {SRC_W{1'b0}};
      end
    end else begin
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        if (qi_push[p]) begin
          qi_ptr_q[p] <= qi_pick[p] + 1'b1;
        end
      end
    end
  end

  // Two entries per partition, the head and the one behind it. Both are
  // visible so the second can be checked for holds before it moves up.
  reg  [NK_PARTS-1:0] hd_valid;
  reg  [NK_PARTS-1:0] nx_valid;
  reg  [     Q_W-1:0] hd_entry_q[0:NK_PARTS-1];
  reg  [     Q_W-1:0] nx_entry_q[0:NK_PARTS-1];
  wire [NK_PARTS-1:0] hd_pop;

  assign qi_ready = ~nx_valid;

  genvar g;
  generate
    for (g = 0; g < NK_PARTS; g = g + 1) begin : g_queue
      assign qi_push[g] = qi_any[g] && qi_ready[g];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hd_valid[g] <= 1'b0;
          nx_valid[g] <= 1'b0;
        end else if (hd_pop[g]) begin
          hd_valid[g] <= nx_valid[g] || qi_push[g];
          nx_valid[g] <= 1'b0;
        end else if (qi_push[g]) begin
          hd_valid[g] <= 1'b1;
          nx_valid[g] <= hd_valid[g];
        end
      end

      always @(posedge clk_i) begin
        if (hd_pop[g]) begin
          hd_entry_q[g] <= nx_valid[g] ? nx_entry_q[g] : qi_entry[g];
        end else if (qi_push[g] && !hd_valid[g]) begin
          hd_entry_q[g] <= qi_entry[g];
        end
        if (qi_push[g] && hd_valid[g] && !hd_pop[g]) begin
          nx_entry_q[g] <= qi_entry[g];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- head fields
  reg [BLK_W-1:0] hd_block[0:NK_PARTS-1];
  reg [BLK_W-1:0] nx_block[0:NK_PARTS-1];
  reg [NK_PARTS-1:0] hd_write;
  reg [NK_PARTS-1:0] hd_long;
  reg [NK_PARTS-1:0] hd_blocked;

  always @(*) begin : head_fields
    integer p;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      hd_block[p]   = hd_entry_q[p][Q_ADDR_LSB+NK_BLOCK_LSB+:BLK_W];
      nx_block[p]   = nx_entry_q[p][Q_ADDR_LSB+NK_BLOCK_LSB+:BLK_W];
      hd_write[p]   = hd_entry_q[p][Q_OP_LSB+:NK_OP_W] == NK_OP_WRITE;
      hd_long[p]    = hd_entry_q[p][Q_SIZE_LSB+:NK_SIZE_W] == NK_SZ_64;
      hd_blocked[p] = hd_entry_q[p][Q_BLOCKED];
    end
  end

  // ==========================================================================
  // Same-block hold
  // ==========================================================================

  // A request is compared with every burst in flight as it enters its
  // partition queue, through the partition's own search port. Its hold set
  // then only shrinks as bursts complete, or grows when a burst of the same
  // block issues, so the head never waits for a search.
  reg  [     IDS-1:0] hz_mask_q[0:NK_PARTS-1];
  reg  [     IDS-1:0] nz_mask_q[0:NK_PARTS-1];
  reg  [     IDS-1:0] in_hit   [0:NK_PARTS-1];
  reg  [   BLK_W-1:0] in_block [0:NK_PARTS-1];
  wire [NK_PARTS-1:0] hz_hold;

  always @(*) begin : hold_search
    integer i;
    integer p;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      in_block[p] = qi_entry[p][Q_ADDR_LSB+NK_BLOCK_LSB+:BLK_W];
      for (i = 0; i < IDS; i = i + 1) begin
        in_hit[p][i] = cam_valid_q[i] && (cam_block_q[i] == in_block[p]);
      end
    end
  end

  generate
    for (g = 0; g < NK_PARTS; g = g + 1) begin : g_hold
      assign hz_hold[g] = |hz_mask_q[g];
    end
  endgenerate

  // ==========================================================================
  // Issue arbiter
  // ==========================================================================

  wire                      pool_avail;
  wire       [    ID_W-1:0] pool_id;
  wire       [NK_PARTS-1:0] quota_ok;
  wire       [NK_PARTS-1:0] ids_held;
  wire                      ar_ready;
  wire                      aw_ready;
  wire                      wq_ready;

  reg        [NK_PARTS-1:0] elig;
  reg signed [   DEF_W-1:0] def_q      [0:NK_PARTS-1];
  reg signed [   DEF_W-1:0] def_d      [0:NK_PARTS-1];
  reg signed [   DEF_W-1:0] def_weight [0:NK_PARTS-1];
  reg signed [   DEF_W-1:0] def_refill [0:NK_PARTS-1];
  reg        [NK_PARTS-1:0] rich;
  reg        [NK_PARTS-1:0] refill_pos;
  reg        [NK_PARTS-1:0] iss_cand;
  reg                       any_rich;
  reg                       refill;
  reg        [         1:0] iss_ptr_q;
  reg        [         1:0] iss_pick;
  reg                       iss_fire;
  reg        [         1:0] iss_c;

  always @(*) begin : issue_arb
    integer p;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      elig[p] = hd_valid[p] && !hz_hold[p] && quota_ok[p] && pool_avail &&
                (hd_blocked[p] || (hd_write[p] ? (aw_ready && wq_ready) : ar_ready));
      def_weight[p] = (cfg_weight_q[p] == {NK_WEIGHT_W{1'b0}}) ? 10'sd1 :
          $signed({2'b00, cfg_weight_q[p]});
      def_refill[p] = (def_q[p] > def_weight[p]) ? (def_weight[p] <<< 1) : def_q[p] + def_weight[p];
      rich[p] = def_q[p] > 10'sd0;
      refill_pos[p] = def_refill[p] > 10'sd0;
    end
    any_rich = |(elig & rich);
    refill   = !any_rich && (|elig);
    iss_cand = any_rich ? (elig & rich) : (elig & refill_pos);

    iss_fire = 1'b0;
    iss_pick = 2'd0;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      iss_c = iss_ptr_q + p[1:0];
      if (!iss_fire && iss_cand[iss_c]) begin
        iss_fire = 1'b1;
        iss_pick = iss_c;
      end
    end

    for (p = 0; p < NK_PARTS; p = p + 1) begin
      def_d[p] = refill ? def_refill[p] : def_q[p];
      if (iss_fire && iss_pick == p[1:0]) begin
        def_d[p] = def_d[p] - (hd_long[p] ? 10'sd2 : 10'sd1);
      end
      if (!hd_valid[p]) begin
        def_d[p] = 10'sd0;
      end
    end
  end

  assign hd_pop = iss_fire ? (4'b0001 << iss_pick) : 4'b0000;

  // ---------------------------------------------------------------- issued request
  wire [           Q_W-1:0] iss_entry;
  wire [    NK_PADDR_W-1:0] iss_addr;
  wire [         BLK_W-1:0] iss_block;
  wire                      iss_blocked;
  wire                      iss_write;
  wire                      iss_long;
  wire                      iss_axi;
  wire [    NK_PADDR_W-1:0] iss_axi_addr;
  wire [    NK_BLOCK_W-1:0] iss_data;
  wire [NK_BLOCK_BYTES-1:0] iss_mask;
  wire [        BEAT_W-1:0] iss_beat0;
  wire [        STRB_W-1:0] iss_strb0;
  wire [           IDS-1:0] iss_onehot;

  assign iss_entry = hd_entry_q[iss_pick];
  assign iss_addr = iss_entry[Q_ADDR_LSB+:NK_PADDR_W];
  assign iss_block = iss_addr[NK_PADDR_W-1:NK_BLOCK_LSB];
  assign iss_blocked = iss_entry[Q_BLOCKED];
  assign iss_write = iss_entry[Q_OP_LSB+:NK_OP_W] == NK_OP_WRITE;
  assign iss_long = iss_entry[Q_SIZE_LSB+:NK_SIZE_W] == NK_SZ_64;
  assign iss_axi = iss_fire && !iss_blocked;
  assign iss_data = iss_entry[Q_DATA_LSB+:NK_BLOCK_W];
  assign iss_mask = iss_entry[Q_MASK_LSB+:NK_BLOCK_BYTES];
  assign iss_onehot = {{(IDS - 1) {1'b0}}, 1'b1} << pool_id;

  // One beat at the 32-byte aligned address, or two at the 64-byte one.
  assign iss_axi_addr = iss_long ? {iss_block, 6'd0} : {iss_addr[NK_PADDR_W-1:5], 5'd0};
  assign iss_beat0    = (iss_long || !iss_addr[5]) ? iss_data[BEAT_W-1:0] : iss_data[NK_BLOCK_W-1:BEAT_W];
  assign iss_strb0    = (iss_long || !iss_addr[5]) ? iss_mask[STRB_W-1:0] :
                                                     iss_mask[NK_BLOCK_BYTES-1:STRB_W];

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

  reg [IDS-1:0] hz_mask_d[0:NK_PARTS-1];
  reg [IDS-1:0] nz_mask_d[0:NK_PARTS-1];
  reg [IDS-1:0] in_mask_d[0:NK_PARTS-1];

  always @(*) begin : hold_next
    integer p;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      hz_mask_d[p] = hz_mask_q[p];
      nz_mask_d[p] = nz_mask_q[p];
      in_mask_d[p] = in_hit[p];
      if (iss_axi && hd_valid[p] && hd_block[p] == iss_block) begin
        hz_mask_d[p] = hz_mask_d[p] | iss_onehot;
      end
      if (iss_axi && nx_valid[p] && nx_block[p] == iss_block) begin
        nz_mask_d[p] = nz_mask_d[p] | iss_onehot;
      end
      if (iss_axi && in_block[p] == iss_block) begin
        in_mask_d[p] = in_mask_d[p] | iss_onehot;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : state_regs
    integer p;
    if (!rst_ni) begin
      cam_valid_q <= {IDS{1'b0}};
      done_q      <= {IDS{1'b0}};
      iss_ptr_q   <= 2'd0;
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        hz_mask_q[p] <= {IDS{1'b0}};
        nz_mask_q[p] <= {IDS{1'b0}};
        def_q[p]     <= 10'sd0;
      end
    end else begin
      cam_valid_q <= cam_valid_d;
      done_q      <= done_d;
      if (iss_fire) begin
        iss_ptr_q <= (def_d[iss_pick] > 10'sd0) ? iss_pick : iss_pick + 2'd1;
      end
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        def_q[p] <= def_d[p];
        if (hd_pop[p]) begin
          hz_mask_q[p] <= nx_valid[p] ? (nz_mask_d[p] & cam_valid_d) :
                          qi_push[p] ? (in_mask_d[p] & cam_valid_d) : {IDS{1'b0}};
          nz_mask_q[p] <= {IDS{1'b0}};
        end else if (qi_push[p] && !hd_valid[p]) begin
          hz_mask_q[p] <= in_mask_d[p] & cam_valid_d;
        end else begin
          hz_mask_q[p] <= hd_valid[p] ? (hz_mask_d[p] & cam_valid_d) : {IDS{1'b0}};
          nz_mask_q[p] <= qi_push[p] ? (in_mask_d[p] & cam_valid_d) :
                          nx_valid[p] ? (nz_mask_d[p] & cam_valid_d) : {IDS{1'b0}};
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (iss_fire) begin
      ctx_row_q[pool_id]    <= iss_entry[Q_ROW_LSB+:NK_NODE_Y_W];
      ctx_srcx_q[pool_id]   <= iss_entry[Q_SRCX_LSB+:NK_NODE_X_W];
      ctx_tag_q[pool_id]    <= iss_entry[Q_TAG_LSB+:NK_TAG_W];
      ctx_vc_q[pool_id]     <= iss_entry[Q_VC];
      ctx_part_q[pool_id]   <= iss_pick;
      ctx_op_q[pool_id]     <= iss_entry[Q_OP_LSB+:NK_OP_W];
      ctx_size_q[pool_id]   <= iss_entry[Q_SIZE_LSB+:NK_SIZE_W];
      ctx_lo_q[pool_id]     <= iss_addr[NK_BLOCK_LSB-1:0];
      cam_block_q[pool_id]  <= iss_block;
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
  // AXI request channels
  // ==========================================================================

  wire [AR_W-1:0] ar_out;
  wire [AW_W-1:0] aw_out;
  wire [WQ_W-1:0] wq_out;
  wire            wq_valid;
  wire            wq_pop;
  wire            is_fetch;

  assign is_fetch = iss_entry[Q_OP_LSB+:NK_OP_W] == NK_OP_FETCH;

  nk_axi_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (iss_axi && !iss_write),
      .in_ready_o (ar_ready),
      .in_data_i  ({is_fetch, iss_long, pool_id, iss_axi_addr}),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_out)
  );

  nk_axi_skid #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (iss_axi && iss_write),
      .in_ready_o (aw_ready),
      .in_data_i  ({iss_long, pool_id, iss_axi_addr}),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out)
  );

  nk_axi_skid #(
      .WIDTH(WQ_W)
  ) u_wq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(iss_axi && iss_write),
      .in_ready_o(wq_ready),
      .in_data_i({
        iss_long,
        iss_mask[NK_BLOCK_BYTES-1:STRB_W],
        iss_data[NK_BLOCK_W-1:BEAT_W],
        iss_strb0,
        iss_beat0
      }),
      .out_valid_o(wq_valid),
      .out_ready_i(wq_pop),
      .out_data_o(wq_out)
  );

  assign m_axi_araddr_o  = ar_out[NK_PADDR_W-1:0];
  assign m_axi_arid_o    = ar_out[NK_PADDR_W+:ID_W];
  assign m_axi_arlen_o   = {7'd0, ar_out[NK_PADDR_W+ID_W]};
  assign m_axi_arprot_o  = {ar_out[NK_PADDR_W+ID_W+1], 2'b10};
  assign m_axi_arsize_o  = AXI_SIZE_32B;
  assign m_axi_arburst_o = AXI_INCR;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = AXI_CACHE;
  assign m_axi_arqos_o   = 4'd0;

  assign m_axi_awaddr_o  = aw_out[NK_PADDR_W-1:0];
  assign m_axi_awid_o    = aw_out[NK_PADDR_W+:ID_W];
  assign m_axi_awlen_o   = {7'd0, aw_out[NK_PADDR_W+ID_W]};
  assign m_axi_awprot_o  = 3'b010;
  assign m_axi_awsize_o  = AXI_SIZE_32B;
  assign m_axi_awburst_o = AXI_INCR;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = AXI_CACHE;
  assign m_axi_awqos_o   = 4'd0;

  // ---------------------------------------------------------------- write data
  reg               w_valid_q;
  reg               w_beat_q;
  reg               w_last_q;
  reg  [BEAT_W-1:0] w_data_q;
  reg  [STRB_W-1:0] w_strb_q;
  wire              w_free;
  wire              w_two;

  assign w_free = !w_valid_q || m_axi_wready_i;
  assign w_two  = wq_out[WQ_W-1];
  assign wq_pop = w_free && wq_valid && (!w_two || w_beat_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (w_free) begin
      w_valid_q <= wq_valid;
      if (wq_valid) begin
        w_last_q <= !w_two || w_beat_q;
        w_beat_q <= w_two && !w_beat_q;
      end
    end
  end

  always @(posedge clk_i) begin
    if (w_free && wq_valid) begin
      w_data_q <= w_beat_q ? wq_out[2*BEAT_W+STRB_W-1:BEAT_W+STRB_W] : wq_out[BEAT_W-1:0];
      w_strb_q <= w_beat_q ? wq_out[2*(BEAT_W+STRB_W)-1:2*BEAT_W+STRB_W] :
                             wq_out[BEAT_W+STRB_W-1:BEAT_W];
    end
  end

  assign m_axi_wvalid_o = w_valid_q;
  assign m_axi_wdata_o  = w_data_q;
  assign m_axi_wstrb_o  = w_strb_q;
  assign m_axi_wlast_o  = w_last_q;

  // ==========================================================================
  // Error reports
  // ==========================================================================

  reg                     err_valid_q;
  reg [NK_ERR_KIND_W-1:0] err_kind_q;
  reg [      NK_OP_W-1:0] err_op_q;
  reg [    NK_NODE_W-1:0] err_node_q;
  reg [    NK_PART_W-1:0] err_part_q;
  reg [   NK_PADDR_W-1:0] err_addr_q;
  reg [              1:0] rep_ptr_q;
  reg [              1:0] rep_pick;
  reg                     rep_any;
  reg [              1:0] rep_c;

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
      err_kind_q <= rep_kind[rep_pick*NK_ERR_KIND_W+:NK_ERR_KIND_W];
      err_op_q   <= rep_op[rep_pick*NK_OP_W+:NK_OP_W];
      err_node_q <= rep_node[rep_pick*NK_NODE_W+:NK_NODE_W];
      err_part_q <= rep_part[rep_pick*NK_PART_W+:NK_PART_W];
      err_addr_q <= rep_addr[rep_pick*NK_PADDR_W+:NK_PADDR_W];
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
    busy_d = ids_held | hd_valid;
    for (k = 0; k < ROWS; k = k + 1) begin
      busy_d = busy_d | asm_busy[k*NK_PARTS+:NK_PARTS];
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
