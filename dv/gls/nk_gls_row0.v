// ============================================================================
// nk_gls_row0.v : tile 0 with the edge nodes, for gate-level runs
// ============================================================================

module nk_gls_row0 (
    clk_i,
    clk_test_i,
    rst_ni,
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
    s_axil_awaddr_i,
    s_axil_awprot_i,
    s_axil_awvalid_i,
    s_axil_awready_o,
    s_axil_wdata_i,
    s_axil_wstrb_i,
    s_axil_wvalid_i,
    s_axil_wready_o,
    s_axil_bresp_o,
    s_axil_bvalid_o,
    s_axil_bready_i,
    s_axil_araddr_i,
    s_axil_arprot_i,
    s_axil_arvalid_i,
    s_axil_arready_o,
    s_axil_rdata_o,
    s_axil_rresp_o,
    s_axil_rvalid_o,
    s_axil_rready_i,
    clk_step_req_o,
    clk_step_o,
    clk_step_ack_i,
    temp_req_o,
    temp_valid_i,
    temp_code_i,
    irq_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_cfg.vh"
  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lhm.vh"

  localparam DIRS = 4;
  localparam DIR_WEST = 3;
  localparam REPORTERS = NK_TILES + 1;
  localparam AXI_ID_W = 6;
  localparam AXI_DATA_W = 256;

  input wire clk_i;
  input wire clk_test_i;
  input wire rst_ni;
  output wire [AXI_ID_W-1:0] m_axi_awid_o;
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
  output wire [AXI_DATA_W-1:0] m_axi_wdata_o;
  output wire [AXI_DATA_W/8-1:0] m_axi_wstrb_o;
  output wire m_axi_wlast_o;
  output wire m_axi_wvalid_o;
  input wire m_axi_wready_i;
  input wire [AXI_ID_W-1:0] m_axi_bid_i;
  input wire [1:0] m_axi_bresp_i;
  input wire m_axi_bvalid_i;
  output wire m_axi_bready_o;
  output wire [AXI_ID_W-1:0] m_axi_arid_o;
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
  input wire [AXI_ID_W-1:0] m_axi_rid_i;
  input wire [AXI_DATA_W-1:0] m_axi_rdata_i;
  input wire [1:0] m_axi_rresp_i;
  input wire m_axi_rlast_i;
  input wire m_axi_rvalid_i;
  output wire m_axi_rready_o;
  input wire [15:0] s_axil_awaddr_i;
  input wire [2:0] s_axil_awprot_i;
  input wire s_axil_awvalid_i;
  output wire s_axil_awready_o;
  input wire [31:0] s_axil_wdata_i;
  input wire [3:0] s_axil_wstrb_i;
  input wire s_axil_wvalid_i;
  output wire s_axil_wready_o;
  output wire [1:0] s_axil_bresp_o;
  output wire s_axil_bvalid_o;
  input wire s_axil_bready_i;
  input wire [15:0] s_axil_araddr_i;
  input wire [2:0] s_axil_arprot_i;
  input wire s_axil_arvalid_i;
  output wire s_axil_arready_o;
  output wire [31:0] s_axil_rdata_o;
  output wire [1:0] s_axil_rresp_o;
  output wire s_axil_rvalid_o;
  input wire s_axil_rready_i;
  output wire clk_step_req_o;
  output wire [3:0] clk_step_o;
  input wire clk_step_ack_i;
  output wire temp_req_o;
  input wire temp_valid_i;
  input wire [7:0] temp_code_i;
  output wire irq_o;

  // ---------------------------------------------------------------- reset
  wire rst_sync_n;

  nk_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // ---------------------------------------------------------------- tile 0 links
  // Tile 0 keeps its west link to row 0 of nk_axi. Its other links lead to
  // tiles that are not built here and are held idle.
  wire [          DIRS-1:0] tile_in_valid;
  wire [DIRS*NK_FLIT_W-1:0] tile_in_flit;
  wire [          DIRS-1:0] tile_in_credit_valid;
  wire [DIRS*NK_VCID_W-1:0] tile_in_credit_vc;
  wire [          DIRS-1:0] tile_out_valid;
  wire [DIRS*NK_FLIT_W-1:0] tile_out_flit;
  wire [          DIRS-1:0] tile_out_credit_valid;
  wire [DIRS*NK_VCID_W-1:0] tile_out_credit_vc;

  wire [       NK_MESH_DIM-1:0] axi_in_valid;
  wire [NK_MESH_DIM*NK_FLIT_W-1:0] axi_in_flit;
  wire [       NK_MESH_DIM-1:0] axi_in_credit_valid;
  wire [NK_MESH_DIM*NK_VCID_W-1:0] axi_in_credit_vc;
  wire [       NK_MESH_DIM-1:0] axi_out_valid;
  wire [NK_MESH_DIM*NK_FLIT_W-1:0] axi_out_flit;
  wire [       NK_MESH_DIM-1:0] axi_out_credit_valid;
  wire [NK_MESH_DIM*NK_VCID_W-1:0] axi_out_credit_vc;

  genvar dir;
  generate
    for (dir = 0; dir < DIRS; dir = dir + 1) begin : g_dir
      if (dir == DIR_WEST) begin : g_axi_link
        assign tile_in_valid[dir] = axi_out_valid[0];
        assign tile_in_flit[dir*NK_FLIT_W+:NK_FLIT_W] = axi_out_flit[0+:NK_FLIT_W];
        assign tile_out_credit_valid[dir] = axi_in_credit_valid[0];
        assign tile_out_credit_vc[dir*NK_VCID_W+:NK_VCID_W] = axi_in_credit_vc[0+:NK_VCID_W];
      end else begin : g_idle
        assign tile_in_valid[dir] = 1'b0;
        assign tile_in_flit[dir*NK_FLIT_W+:NK_FLIT_W] = {NK_FLIT_W{1'b0}};
        assign tile_out_credit_valid[dir] = 1'b0;
        assign tile_out_credit_vc[dir*NK_VCID_W+:NK_VCID_W] = {NK_VCID_W{1'b0}};
      end
    end
  endgenerate

  assign axi_in_valid = {{(NK_MESH_DIM - 1) {1'b0}}, tile_out_valid[DIR_WEST]};
  assign axi_in_flit = {{((NK_MESH_DIM - 1) * NK_FLIT_W) {1'b0}},
                        tile_out_flit[DIR_WEST*NK_FLIT_W+:NK_FLIT_W]};
  assign axi_out_credit_valid = {{(NK_MESH_DIM - 1) {1'b0}}, tile_in_credit_valid[DIR_WEST]};
  assign axi_out_credit_vc = {{((NK_MESH_DIM - 1) * NK_VCID_W) {1'b0}},
                              tile_in_credit_vc[DIR_WEST*NK_VCID_W+:NK_VCID_W]};

  // ---------------------------------------------------------------- lane test bus and lane maps
  wire                         tst_valid;
  wire [     NK_TST_CMD_W-1:0] tst_cmd;
  wire [     NK_TILE_ID_W-1:0] tst_tile;
  wire [    NK_LHM_SLOT_W-1:0] tst_slot;
  wire [   NK_TST_WCODE_W-1:0] tst_word;
  wire [        NK_LANE_W-1:0] tst_data;
  wire [     NK_LN_IDLE_W-1:0] tst_idle;
  wire                         tile_tst_done;
  wire [     NK_TST_RES_W-1:0] tile_tst_result;
  wire [         NK_TILES-1:0] map_req;
  wire                         map_copy;
  wire [    NK_LHM_SLOT_W-1:0] map_from;
  wire [    NK_LHM_SLOT_W-1:0] map_to;
  wire [     NK_LHM_MAP_W-1:0] map;
  wire                         tile_map_ack;

  // ---------------------------------------------------------------- cluster services
  wire [         NK_CFG_W-1:0] cfg;
  wire [         NK_HARTS-1:0] mtip;
  wire [         NK_HARTS-1:0] msip;
  wire [         NK_HARTS-1:0] meip;
  wire [         NK_HARTS-1:0] barrier_evt;
  wire [NK_HARTS*NK_PADDR_W-1:0] boot_addr;
  wire [         NK_HARTS-1:0] fetch_en;
  wire [         NK_TILES-1:0] hold;
  wire [         NK_TILES-1:0] icache_inv;
  wire                         tile_held;
  wire [                  3:0] axi_busy;

  wire [          REPORTERS-1:0] err_valid;
  wire [          REPORTERS-1:0] err_ready;
  wire [REPORTERS*NK_ERR_KIND_W-1:0] err_kind;
  wire [        REPORTERS*4-1:0] err_op;
  wire [REPORTERS*NK_NODE_W-1:0] err_node;
  wire [REPORTERS*NK_PART_W-1:0] err_part;
  wire [REPORTERS*NK_PADDR_W-1:0] err_addr;

  // Tiles 1 to 15 report nothing and are always held.
  assign err_valid[NK_TILES-1:1] = {(NK_TILES - 1) {1'b0}};
  assign err_kind[NK_TILES*NK_ERR_KIND_W-1:NK_ERR_KIND_W] = {((NK_TILES - 1) * NK_ERR_KIND_W) {1'b0}};
  assign err_op[NK_TILES*4-1:4] = {((NK_TILES - 1) * 4) {1'b0}};
  assign err_node[NK_TILES*NK_NODE_W-1:NK_NODE_W] = {((NK_TILES - 1) * NK_NODE_W) {1'b0}};
  assign err_part[NK_TILES*NK_PART_W-1:NK_PART_W] = {((NK_TILES - 1) * NK_PART_W) {1'b0}};
  assign err_addr[NK_TILES*NK_PADDR_W-1:NK_PADDR_W] = {((NK_TILES - 1) * NK_PADDR_W) {1'b0}};

  // ---------------------------------------------------------------- edge node links
  // nk_part and nk_lhm sit beyond tiles 3 and 7, which are not built, so
  // their mesh ports stay idle.
  wire                 part_in_valid = 1'b0;
  wire [NK_FLIT_W-1:0] part_in_flit = {NK_FLIT_W{1'b0}};
  wire                 part_in_credit_valid;
  wire [NK_VCID_W-1:0] part_in_credit_vc;
  wire                 part_out_valid;
  wire [NK_FLIT_W-1:0] part_out_flit;
  wire                 part_out_credit_valid = 1'b0;
  wire [NK_VCID_W-1:0] part_out_credit_vc = {NK_VCID_W{1'b0}};

  wire                 lhm_in_valid = 1'b0;
  wire [NK_FLIT_W-1:0] lhm_in_flit = {NK_FLIT_W{1'b0}};
  wire                 lhm_in_credit_valid;
  wire [NK_VCID_W-1:0] lhm_in_credit_vc;
  wire                 lhm_out_valid;
  wire [NK_FLIT_W-1:0] lhm_out_flit;
  wire                 lhm_out_credit_valid = 1'b0;
  wire [NK_VCID_W-1:0] lhm_out_credit_vc = {NK_VCID_W{1'b0}};

  // ---------------------------------------------------------------- absent tiles
  // Tiles 1 to 15 report as held and never answer the test bus or a map.
  wire [            NK_TILES-1:0] held = {{(NK_TILES - 1) {1'b1}}, tile_held};
  wire [            NK_TILES-1:0] tst_done = {{(NK_TILES - 1) {1'b0}}, tile_tst_done};
  wire [NK_TILES*NK_TST_RES_W-1:0] tst_result = {{((NK_TILES - 1) * NK_TST_RES_W) {1'b0}},
                                                 tile_tst_result};
  wire [            NK_TILES-1:0] map_ack = {{(NK_TILES - 1) {1'b0}}, tile_map_ack};

  // Outputs toward the absent tiles and the idle edge ports go nowhere.
  wire unused_absent = ^{axi_in_credit_valid[NK_MESH_DIM-1:1],
                         axi_in_credit_vc[NK_MESH_DIM*NK_VCID_W-1:NK_VCID_W],
                         axi_out_flit[NK_MESH_DIM*NK_FLIT_W-1:NK_FLIT_W],
                         axi_out_valid[NK_MESH_DIM-1:1],
                         barrier_evt[NK_HARTS-1:1],
                         boot_addr[NK_HARTS*NK_PADDR_W-1:NK_PADDR_W],
                         fetch_en[NK_HARTS-1:1],
                         hold[NK_TILES-1:1],
                         icache_inv[NK_TILES-1:1],
                         map_req[NK_TILES-1:1],
                         meip[NK_HARTS-1:1],
                         msip[NK_HARTS-1:1],
                         mtip[NK_HARTS-1:1],
                         part_in_credit_valid,
                         part_in_credit_vc,
                         part_out_flit,
                         part_out_valid,
                         lhm_in_credit_valid,
                         lhm_in_credit_vc,
                         lhm_out_flit,
                         lhm_out_valid,
                         tile_in_credit_vc[DIR_WEST*NK_VCID_W-1:0],
                         tile_out_flit[DIR_WEST*NK_FLIT_W-1:0]};

  // ---------------------------------------------------------------- tile 0
  nk_tile u_tile (
      .clk_i                  (clk_i),
      .clk_test_i             (clk_test_i),
      .rst_ni                 (rst_sync_n),
      .tile_id_i              ({NK_TILE_ID_W{1'b0}}),
      .cfg_i                  (cfg),
      .mtip_i                 (mtip[0]),
      .msip_i                 (msip[0]),
      .meip_i                 (meip[0]),
      .barrier_evt_i          (barrier_evt[0]),
      .boot_addr_i            (boot_addr[0+:NK_PADDR_W]),
      .fetch_en_i             (fetch_en[0]),
      .hold_i                 (hold[0]),
      .icache_inv_i           (icache_inv[0]),
      .held_o                 (tile_held),
      .tile_in_valid_i        (tile_in_valid),
      .tile_in_flit_i         (tile_in_flit),
      .tile_in_credit_valid_o (tile_in_credit_valid),
      .tile_in_credit_vc_o    (tile_in_credit_vc),
      .tile_out_valid_o       (tile_out_valid),
      .tile_out_flit_o        (tile_out_flit),
      .tile_out_credit_valid_i(tile_out_credit_valid),
      .tile_out_credit_vc_i   (tile_out_credit_vc),
      .err_valid_o            (err_valid[0]),
      .err_ready_i            (err_ready[0]),
      .err_kind_o             (err_kind[0+:NK_ERR_KIND_W]),
      .err_op_o               (err_op[0+:4]),
      .err_node_o             (err_node[0+:NK_NODE_W]),
      .err_part_o             (err_part[0+:NK_PART_W]),
      .err_addr_o             (err_addr[0+:NK_PADDR_W]),
      .tst_valid_i            (tst_valid),
      .tst_cmd_i              (tst_cmd),
      .tst_tile_i             (tst_tile),
      .tst_slot_i             (tst_slot),
      .tst_word_i             (tst_word),
      .tst_data_i             (tst_data),
      .tst_idle_i             (tst_idle),
      .tst_done_o             (tile_tst_done),
      .tst_result_o           (tile_tst_result),
      .map_req_i              (map_req[0]),
      .map_copy_i             (map_copy),
      .map_from_i             (map_from),
      .map_to_i               (map_to),
      .map_i                  (map),
      .map_ack_o              (tile_map_ack)
  );

  // ---------------------------------------------------------------- DRAM port
  nk_axi u_axi (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .cfg_i             (cfg),
      .in_flit_valid_i   (axi_in_valid),
      .in_flit_i         (axi_in_flit),
      .in_credit_valid_o (axi_in_credit_valid),
      .in_credit_vc_o    (axi_in_credit_vc),
      .out_flit_valid_o  (axi_out_valid),
      .out_flit_o        (axi_out_flit),
      .out_credit_valid_i(axi_out_credit_valid),
      .out_credit_vc_i   (axi_out_credit_vc),
      .m_axi_awid_o      (m_axi_awid_o),
      .m_axi_awaddr_o    (m_axi_awaddr_o),
      .m_axi_awlen_o     (m_axi_awlen_o),
      .m_axi_awsize_o    (m_axi_awsize_o),
      .m_axi_awburst_o   (m_axi_awburst_o),
      .m_axi_awlock_o    (m_axi_awlock_o),
      .m_axi_awcache_o   (m_axi_awcache_o),
      .m_axi_awprot_o    (m_axi_awprot_o),
      .m_axi_awqos_o     (m_axi_awqos_o),
      .m_axi_awvalid_o   (m_axi_awvalid_o),
      .m_axi_awready_i   (m_axi_awready_i),
      .m_axi_wdata_o     (m_axi_wdata_o),
      .m_axi_wstrb_o     (m_axi_wstrb_o),
      .m_axi_wlast_o     (m_axi_wlast_o),
      .m_axi_wvalid_o    (m_axi_wvalid_o),
      .m_axi_wready_i    (m_axi_wready_i),
      .m_axi_bid_i       (m_axi_bid_i),
      .m_axi_bresp_i     (m_axi_bresp_i),
      .m_axi_bvalid_i    (m_axi_bvalid_i),
      .m_axi_bready_o    (m_axi_bready_o),
      .m_axi_arid_o      (m_axi_arid_o),
      .m_axi_araddr_o    (m_axi_araddr_o),
      .m_axi_arlen_o     (m_axi_arlen_o),
      .m_axi_arsize_o    (m_axi_arsize_o),
      .m_axi_arburst_o   (m_axi_arburst_o),
      .m_axi_arlock_o    (m_axi_arlock_o),
      .m_axi_arcache_o   (m_axi_arcache_o),
      .m_axi_arprot_o    (m_axi_arprot_o),
      .m_axi_arqos_o     (m_axi_arqos_o),
      .m_axi_arvalid_o   (m_axi_arvalid_o),
      .m_axi_arready_i   (m_axi_arready_i),
      .m_axi_rid_i       (m_axi_rid_i),
      .m_axi_rdata_i     (m_axi_rdata_i),
      .m_axi_rresp_i     (m_axi_rresp_i),
      .m_axi_rlast_i     (m_axi_rlast_i),
      .m_axi_rvalid_i    (m_axi_rvalid_i),
      .m_axi_rready_o    (m_axi_rready_o),
      .err_valid_o       (err_valid[NK_TILES]),
      .err_ready_i       (err_ready[NK_TILES]),
      .err_kind_o        (err_kind[NK_TILES*NK_ERR_KIND_W+:NK_ERR_KIND_W]),
      .err_op_o          (err_op[NK_TILES*4+:4]),
      .err_node_o        (err_node[NK_TILES*NK_NODE_W+:NK_NODE_W]),
      .err_part_o        (err_part[NK_TILES*NK_PART_W+:NK_PART_W]),
      .err_addr_o        (err_addr[NK_TILES*NK_PADDR_W+:NK_PADDR_W]),
      .busy_o            (axi_busy)
  );

  // ---------------------------------------------------------------- cluster services
  wire [           63:0] mtime;
  wire                   lhm_hold;
  wire                   lhm_held;
  wire [NK_LHM_IRQS-1:0] lhm_irq_set;
  wire [           31:0] hist_rdptr;
  wire [           31:0] hist_wrptr;
  wire                   lhm_reg_valid;
  wire                   lhm_reg_write;
  wire [           15:0] lhm_reg_addr;
  wire [           31:0] lhm_reg_wdata;
  wire [            3:0] lhm_reg_wstrb;
  wire                   lhm_reg_ready;
  wire [           31:0] lhm_reg_rdata;
  wire                   lhm_reg_err;

  nk_part u_part (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_awprot_i   (s_axil_awprot_i),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_arprot_i   (s_axil_arprot_i),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .in_flit_valid_i   (part_in_valid),
      .in_flit_i         (part_in_flit),
      .in_credit_valid_o (part_in_credit_valid),
      .in_credit_vc_o    (part_in_credit_vc),
      .out_flit_valid_o  (part_out_valid),
      .out_flit_o        (part_out_flit),
      .out_credit_valid_i(part_out_credit_valid),
      .out_credit_vc_i   (part_out_credit_vc),
      .cfg_o             (cfg),
      .mtip_o            (mtip),
      .msip_o            (msip),
      .meip_o            (meip),
      .barrier_evt_o     (barrier_evt),
      .boot_addr_o       (boot_addr),
      .fetch_en_o        (fetch_en),
      .hold_o            (hold),
      .icache_inv_o      (icache_inv),
      .held_i            (held),
      .mtime_o           (mtime),
      .lhm_hold_o        (lhm_hold),
      .lhm_held_i        (lhm_held),
      .lhm_irq_set_i     (lhm_irq_set),
      .hist_rdptr_o      (hist_rdptr),
      .hist_wrptr_i      (hist_wrptr),
      .lhm_reg_valid_o   (lhm_reg_valid),
      .lhm_reg_write_o   (lhm_reg_write),
      .lhm_reg_addr_o    (lhm_reg_addr),
      .lhm_reg_wdata_o   (lhm_reg_wdata),
      .lhm_reg_wstrb_o   (lhm_reg_wstrb),
      .lhm_reg_ready_i   (lhm_reg_ready),
      .lhm_reg_rdata_i   (lhm_reg_rdata),
      .lhm_reg_err_i     (lhm_reg_err),
      .err_valid_i       (err_valid),
      .err_ready_o       (err_ready),
      .err_kind_i        (err_kind),
      .err_op_i          (err_op),
      .err_node_i        (err_node),
      .err_part_i        (err_part),
      .err_addr_i        (err_addr),
      .axi_busy_i        (axi_busy),
      .irq_o             (irq_o)
  );

  // ---------------------------------------------------------------- lane health monitor
  nk_lhm u_lhm (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .reg_valid_i       (lhm_reg_valid),
      .reg_write_i       (lhm_reg_write),
      .reg_addr_i        (lhm_reg_addr),
      .reg_wdata_i       (lhm_reg_wdata),
      .reg_wstrb_i       (lhm_reg_wstrb),
      .reg_ready_o       (lhm_reg_ready),
      .reg_rdata_o       (lhm_reg_rdata),
      .reg_err_o         (lhm_reg_err),
      .cfg_i             (cfg),
      .mtime_i           (mtime),
      .hold_i            (lhm_hold),
      .held_o            (lhm_held),
      .irq_set_o         (lhm_irq_set),
      .hist_rdptr_i      (hist_rdptr),
      .hist_wrptr_o      (hist_wrptr),
      .in_flit_valid_i   (lhm_in_valid),
      .in_flit_i         (lhm_in_flit),
      .in_credit_valid_o (lhm_in_credit_valid),
      .in_credit_vc_o    (lhm_in_credit_vc),
      .out_flit_valid_o  (lhm_out_valid),
      .out_flit_o        (lhm_out_flit),
      .out_credit_valid_i(lhm_out_credit_valid),
      .out_credit_vc_i   (lhm_out_credit_vc),
      .clk_step_req_o    (clk_step_req_o),
      .clk_step_o        (clk_step_o),
      .clk_step_ack_i    (clk_step_ack_i),
      .temp_req_o        (temp_req_o),
      .temp_valid_i      (temp_valid_i),
      .temp_code_i       (temp_code_i),
      .tst_valid_o       (tst_valid),
      .tst_cmd_o         (tst_cmd),
      .tst_tile_o        (tst_tile),
      .tst_slot_o        (tst_slot),
      .tst_word_o        (tst_word),
      .tst_data_o        (tst_data),
      .tst_idle_o        (tst_idle),
      .tst_done_i        (tst_done),
      .tst_result_i      (tst_result),
      .map_req_o         (map_req),
      .map_copy_o        (map_copy),
      .map_from_o        (map_from),
      .map_to_o          (map_to),
      .map_o             (map),
      .map_ack_i         (map_ack)
  );

endmodule
