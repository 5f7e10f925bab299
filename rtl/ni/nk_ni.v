// ============================================================================
// nk_ni.v : tile network interface
// ============================================================================

module nk_ni (
    clk_i,
    rst_ni,
    cfg_i,
    tile_id_i,
    tpreq_valid_i,
    tpreq_ready_o,
    tpreq_src_i,
    tpreq_id_i,
    tpreq_op_i,
    tpreq_size_i,
    tpreq_addr_i,
    tpreq_mask_i,
    tpreq_wdata_i,
    tprsp_valid_o,
    tprsp_ready_i,
    tprsp_src_o,
    tprsp_id_o,
    tprsp_store_o,
    tprsp_beat_o,
    tprsp_last_o,
    tprsp_data_o,
    tprsp_err_o,
    lnk_out_valid_o,
    lnk_out_flit_o,
    lnk_out_credit_valid_i,
    lnk_out_credit_vc_i,
    lnk_in_valid_i,
    lnk_in_flit_i,
    lnk_in_credit_valid_o,
    lnk_in_credit_vc_o,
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
    hrsp_space_o,
    hrsp_valid_i,
    hrsp_status_i,
    hrsp_data_i,
    err_valid_o,
    err_ready_i,
    err_kind_o,
    err_op_o,
    err_node_o,
    err_part_o,
    err_addr_o,
    idle_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire tpreq_valid_i;
  output wire tpreq_ready_o;
  input wire [NK_SRC_W-1:0] tpreq_src_i;
  input wire [NK_VLSU_ID_W-1:0] tpreq_id_i;
  input wire [NK_OP_W-1:0] tpreq_op_i;
  input wire [NK_SIZE_W-1:0] tpreq_size_i;
  input wire [NK_PADDR_W-1:0] tpreq_addr_i;
  input wire [NK_BLOCK_BYTES-1:0] tpreq_mask_i;
  input wire [NK_BLOCK_W-1:0] tpreq_wdata_i;
  output wire tprsp_valid_o;
  input wire tprsp_ready_i;
  output wire [NK_SRC_W-1:0] tprsp_src_o;
  output wire [NK_VLSU_ID_W-1:0] tprsp_id_o;
  output wire tprsp_store_o;
  output wire [1:0] tprsp_beat_o;
  output wire tprsp_last_o;
  output wire [NK_PAYLOAD_W-1:0] tprsp_data_o;
  output wire tprsp_err_o;
  output reg lnk_out_valid_o;
  output reg [NK_FLIT_W-1:0] lnk_out_flit_o;
  input wire lnk_out_credit_valid_i;
  input wire [NK_VCID_W-1:0] lnk_out_credit_vc_i;
  input wire lnk_in_valid_i;
  input wire [NK_FLIT_W-1:0] lnk_in_flit_i;
  output reg lnk_in_credit_valid_o;
  output reg [NK_VCID_W-1:0] lnk_in_credit_vc_o;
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
  output wire [NK_PARTS-1:0] hrsp_space_o;
  input wire [NK_PARTS-1:0] hrsp_valid_i;
  input wire [NK_PARTS*NK_STATUS_W-1:0] hrsp_status_i;
  input wire [NK_PARTS*NK_BLOCK_W-1:0] hrsp_data_i;
  output wire err_valid_o;
  input wire err_ready_i;
  output wire [NK_ERR_KIND_W-1:0] err_kind_o;
  output wire [NK_OP_W-1:0] err_op_o;
  output wire [NK_NODE_W-1:0] err_node_o;
  output wire [NK_PART_W-1:0] err_part_o;
  output wire [NK_PADDR_W-1:0] err_addr_o;
  output wire idle_o;

  // ---------------------------------------------------------------- configuration
  reg [NK_CFG_W-1:0] cfg_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= {NK_CFG_W{1'b0}};
    end else begin
      cfg_q <= cfg_i;
    end
  end

  wire [NK_PART_W-1:0] tile_part = cfg_q[NK_CFG_TILE_PART_LSB+tile_id_i*NK_PART_W+:NK_PART_W];

  wire [NK_PARTS-1:0] part_vc;
  wire [NK_PARTS-1:0] mesh_en;
  wire [NK_PARTS*NK_RATE_W-1:0] mesh_rate;
  wire [NK_PARTS*NK_BURST_W-1:0] mesh_burst;
  wire [NK_PARTS*NK_WEIGHT_W-1:0] weight;

  genvar part;
  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_cfg
      localparam BASE = part * NK_CFG_PART_W;

      assign part_vc[part] = cfg_q[BASE+NK_CFG_P_VC];
      assign mesh_en[part] = cfg_q[BASE+NK_CFG_P_MEN];
      assign mesh_rate[part*NK_RATE_W+:NK_RATE_W] = cfg_q[BASE+NK_CFG_P_MRATE_LSB+:NK_RATE_W];
      assign mesh_burst[part*NK_BURST_W+:NK_BURST_W] = cfg_q[BASE+NK_CFG_P_MBURST_LSB+:NK_BURST_W];
      assign weight[part*NK_WEIGHT_W+:NK_WEIGHT_W] = cfg_q[BASE+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W];
    end
  endgenerate

  // ---------------------------------------------------------------- link input
  reg                 in_valid_q;
  reg [NK_FLIT_W-1:0] in_flit_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= lnk_in_valid_i;
    end
  end

  // Both link flit registers are qualified by their valid, so they load in
  // every cycle without an enable.
  always @(posedge clk_i) begin
    in_flit_q <= lnk_in_flit_i;
  end

  wire                 in_rsp = in_valid_q && (in_flit_q[NK_F_VNET] == NK_VNET_RSP);
  wire                 in_req = in_valid_q && (in_flit_q[NK_F_VNET] == NK_VNET_REQ);

  // ---------------------------------------------------------------- requester side
  wire                 alloc_ready;
  wire [ NK_TAG_W-1:0] alloc_tag;
  wire                 alloc_valid;
  wire                 req_valid;
  wire [NK_FLIT_W-1:0] req_flit;
  wire                 req_vc;
  wire                 req_grant;

  nk_ni_req u_req (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tile_id_i    (tile_id_i),
      .part_i       (tile_part),
      .vc_i         (part_vc[tile_part]),
      .mesh_rate_i  (mesh_rate),
      .mesh_burst_i (mesh_burst),
      .mesh_en_i    (mesh_en),
      .tpreq_valid_i(tpreq_valid_i),
      .tpreq_ready_o(tpreq_ready_o),
      .tpreq_op_i   (tpreq_op_i),
      .tpreq_size_i (tpreq_size_i),
      .tpreq_addr_i (tpreq_addr_i),
      .tpreq_mask_i (tpreq_mask_i),
      .tpreq_wdata_i(tpreq_wdata_i),
      .alloc_ready_i(alloc_ready),
      .alloc_tag_i  (alloc_tag),
      .alloc_valid_o(alloc_valid),
      .inj_valid_o  (req_valid),
      .inj_flit_o   (req_flit),
      .inj_vc_o     (req_vc),
      .inj_grant_i  (req_grant)
  );

  nk_ni_rsp u_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid),
      .alloc_src_i  (tpreq_src_i),
      .alloc_id_i   (tpreq_id_i),
      .alloc_op_i   (tpreq_op_i),
      .alloc_size_i (tpreq_size_i),
      .alloc_beat_i (tpreq_addr_i[5:4]),
      .alloc_ready_o(alloc_ready),
      .alloc_tag_o  (alloc_tag),
      .flit_valid_i (in_rsp),
      .flit_i       (in_flit_q),
      .tprsp_valid_o(tprsp_valid_o),
      .tprsp_ready_i(tprsp_ready_i),
      .tprsp_src_o  (tprsp_src_o),
      .tprsp_id_o   (tprsp_id_o),
      .tprsp_store_o(tprsp_store_o),
      .tprsp_beat_o (tprsp_beat_o),
      .tprsp_last_o (tprsp_last_o),
      .tprsp_data_o (tprsp_data_o),
      .tprsp_err_o  (tprsp_err_o),
      .idle_o       (idle_o)
  );

  // ---------------------------------------------------------------- home side
  localparam FLITS_W = 3;
  localparam SEG_W = 2;

  wire                               home_credit_valid;
  wire                               home_credit_level;
  wire [               NK_PARTS-1:0] rsp_space;
  wire [               NK_PARTS-1:0] reserve;
  wire [               NK_PARTS-1:0] reserve_self;
  wire [       NK_PARTS*NK_OP_W-1:0] reserve_op;
  wire [     NK_PARTS*NK_SIZE_W-1:0] reserve_size;
  wire [    NK_PARTS*NK_PADDR_W-1:0] reserve_addr;
  wire [      NK_PARTS*NK_TAG_W-1:0] reserve_tag;
  wire [     NK_PARTS*NK_NODE_W-1:0] reserve_node;
  wire [               NK_PARTS-1:0] reserve_level;
  wire [       NK_PARTS*FLITS_W-1:0] reserve_flits;
  wire [         NK_PARTS*SEG_W-1:0] reserve_seg;
  wire [NK_PARTS*NK_BLOCK_WORDS-1:0] reserve_lanes;
  wire                               rsp_valid;
  wire [              NK_FLIT_W-1:0] rsp_flit;
  wire                               rsp_vc;
  wire                               rsp_grant;
  wire [                        1:0] rsp_credit_ok;

  assign hrsp_space_o = rsp_space;

  nk_ni_home u_home (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flit_valid_i   (in_req),
      .flit_i         (in_flit_q),
      .credit_valid_o (home_credit_valid),
      .credit_level_o (home_credit_level),
      .hreq_valid_o   (hreq_valid_o),
      .hreq_ready_i   (hreq_ready_i),
      .hreq_op_o      (hreq_op_o),
      .hreq_size_o    (hreq_size_o),
      .hreq_addr_o    (hreq_addr_o),
      .hreq_mask_o    (hreq_mask_o),
      .hreq_wdata_o   (hreq_wdata_o),
      .hreq_hart_o    (hreq_hart_o),
      .hreq_is_hart_o (hreq_is_hart_o),
      .hnext_valid_o  (hnext_valid_o),
      .hnext_op_o     (hnext_op_o),
      .hnext_size_o   (hnext_size_o),
      .hnext_addr_o   (hnext_addr_o),
      .hnext_mask_o   (hnext_mask_o),
      .space_i        (rsp_space),
      .reserve_o      (reserve),
      .reserve_self_o (reserve_self),
      .reserve_op_o   (reserve_op),
      .reserve_size_o (reserve_size),
      .reserve_addr_o (reserve_addr),
      .reserve_tag_o  (reserve_tag),
      .reserve_node_o (reserve_node),
      .reserve_level_o(reserve_level),
      .reserve_flits_o(reserve_flits),
      .reserve_seg_o  (reserve_seg),
      .reserve_lanes_o(reserve_lanes)
  );

  nk_ni_hrsp u_hrsp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .weight_i       (weight),
      .space_o        (rsp_space),
      .reserve_i      (reserve),
      .reserve_self_i (reserve_self),
      .reserve_op_i   (reserve_op),
      .reserve_size_i (reserve_size),
      .reserve_addr_i (reserve_addr),
      .reserve_tag_i  (reserve_tag),
      .reserve_node_i (reserve_node),
      .reserve_level_i(reserve_level),
      .reserve_flits_i(reserve_flits),
      .reserve_seg_i  (reserve_seg),
      .reserve_lanes_i(reserve_lanes),
      .hrsp_valid_i   (hrsp_valid_i),
      .hrsp_status_i  (hrsp_status_i),
      .hrsp_data_i    (hrsp_data_i),
      .inj_valid_o    (rsp_valid),
      .inj_flit_o     (rsp_flit),
      .inj_vc_o       (rsp_vc),
      .inj_grant_i    (rsp_grant),
      .vc_credit_i    (rsp_credit_ok),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_kind_o     (err_kind_o),
      .err_op_o       (err_op_o),
      .err_node_o     (err_node_o),
      .err_part_o     (err_part_o),
      .err_addr_o     (err_addr_o)
  );

  // ---------------------------------------------------------------- credit return
  // Freed slots are counted per VC and returned one per cycle. That rate is
  // enough because at most one flit arrives per cycle.
  reg     [NK_CREDIT_W-1:0] owed_q     [0:NK_VCS-1];
  reg     [  NK_VCID_W-1:0] owed_ptr_q;
  reg     [  NK_VCID_W-1:0] owed_pick;
  reg                       owed_any;
  integer                   step;

  always @(*) begin
    owed_pick = owed_ptr_q;
    owed_any  = 1'b0;
    for (step = NK_VCS - 1; step >= 0; step = step - 1) begin
      if (owed_q[owed_ptr_q+step[NK_VCID_W-1:0]] != {NK_CREDIT_W{1'b0}}) begin
        owed_pick = owed_ptr_q + step[NK_VCID_W-1:0];
        owed_any  = 1'b1;
      end
    end
  end

  genvar vc;
  generate
    for (vc = 0; vc < NK_VCS; vc = vc + 1) begin : g_owed
      wire freed = (vc < NK_VCS_PER_VNET) ?
                   (home_credit_valid && (home_credit_level == vc[0])) :
                   (in_rsp && (in_flit_q[NK_F_VC] == vc[0]));
      wire sent = owed_any && (owed_pick == vc);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          owed_q[vc] <= {NK_CREDIT_W{1'b0}};
        end else begin
          owed_q[vc] <= owed_q[vc] + {{(NK_CREDIT_W - 1) {1'b0}}, freed} -
                        {{(NK_CREDIT_W - 1) {1'b0}}, sent};
        end
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_ptr_q            <= {NK_VCID_W{1'b0}};
      lnk_in_credit_valid_o <= 1'b0;
      lnk_in_credit_vc_o    <= {NK_VCID_W{1'b0}};
    end else begin
      lnk_in_credit_valid_o <= owed_any;
      lnk_in_credit_vc_o    <= owed_pick;
      if (owed_any) begin
        owed_ptr_q <= owed_pick + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- link output
  // The two injectors share the link flit by flit. A request packet that waits
  // for credits must never hold back a response.
  reg [NK_CREDIT_W-1:0] credit_q[0:NK_VCS-1];
  reg out_prio_q;

  wire [NK_VCID_W-1:0] req_vcid = {NK_VNET_REQ, req_vc};
  wire [NK_VCID_W-1:0] rsp_vcid = {NK_VNET_RSP, rsp_vc};
  wire req_ready = req_valid && (credit_q[req_vcid] != {NK_CREDIT_W{1'b0}});
  wire rsp_ready = rsp_valid && (credit_q[rsp_vcid] != {NK_CREDIT_W{1'b0}});

  assign rsp_grant = rsp_ready && (!req_ready || out_prio_q);
  assign req_grant = req_ready && !rsp_grant;

  assign rsp_credit_ok = {
    credit_q[{NK_VNET_RSP, 1'b1}] != {NK_CREDIT_W{1'b0}},
    credit_q[{NK_VNET_RSP, 1'b0}] != {NK_CREDIT_W{1'b0}}
  };

  generate
    for (vc = 0; vc < NK_VCS; vc = vc + 1) begin : g_credit
      wire used = (req_grant && (req_vcid == vc)) || (rsp_grant && (rsp_vcid == vc));
      wire returned = lnk_out_credit_valid_i && (lnk_out_credit_vc_i == vc);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          credit_q[vc] <= NK_VC_DEPTH[NK_CREDIT_W-1:0];
        end else begin
          credit_q[vc] <= credit_q[vc] + {{(NK_CREDIT_W - 1) {1'b0}}, returned} -
                          {{(NK_CREDIT_W - 1) {1'b0}}, used};
        end
      end
    end
  endgenerate

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lnk_out_valid_o <= 1'b0;
      out_prio_q      <= 1'b0;
    end else begin
      lnk_out_valid_o <= req_grant || rsp_grant;
      if (req_grant || rsp_grant) begin
        out_prio_q <= req_grant;
      end
    end
  end

  always @(posedge clk_i) begin
    lnk_out_flit_o <= rsp_grant ? rsp_flit : req_flit;
  end

endmodule
