// ============================================================================
// nk_smem.v : tile memory, tile port and home bank pipelines
// ============================================================================

module nk_smem (
    clk_i,
    rst_ni,
    cfg_i,
    tile_id_i,
    dreq_valid_i,
    dreq_ready_o,
    dreq_op_i,
    dreq_size_i,
    dreq_addr_i,
    dreq_wdata_i,
    dreq_id_i,
    dreq_check_i,
    dreq_fault_o,
    drsp_valid_o,
    drsp_store_o,
    drsp_id_o,
    drsp_data_o,
    drsp_err_o,
    dgrant_o,
    dgrant_id_o,
    ireq_valid_i,
    ireq_ready_o,
    ireq_addr_i,
    ireq_fault_o,
    irsp_valid_o,
    irsp_beat_o,
    irsp_data_o,
    irsp_err_o,
    vlreq_valid_i,
    vlreq_ready_o,
    vlreq_we_i,
    vlreq_addr_i,
    vlreq_count_i,
    vlreq_mask_i,
    vlreq_wdata_i,
    vlreq_tag_i,
    vlreq_fault_o,
    vlrsp_valid_o,
    vlrsp_data_o,
    vlgrant_o,
    vlgrant_tag_o,
    vrreq_valid_i,
    vrreq_ready_o,
    vrreq_op_i,
    vrreq_size_i,
    vrreq_addr_i,
    vrreq_mask_i,
    vrreq_wdata_i,
    vrreq_id_i,
    vrreq_fault_o,
    vrrsp_valid_o,
    vrrsp_id_o,
    vrrsp_store_o,
    vrrsp_beat_o,
    vrrsp_last_o,
    vrrsp_data_o,
    vrrsp_err_o,
    tpreq_valid_o,
    tpreq_ready_i,
    tpreq_src_o,
    tpreq_id_o,
    tpreq_op_o,
    tpreq_size_o,
    tpreq_addr_o,
    tpreq_mask_o,
    tpreq_wdata_o,
    tprsp_valid_i,
    tprsp_ready_o,
    tprsp_src_i,
    tprsp_id_i,
    tprsp_store_i,
    tprsp_beat_i,
    tprsp_last_i,
    tprsp_data_i,
    tprsp_err_i,
    hreq_valid_i,
    hreq_ready_o,
    hreq_op_i,
    hreq_size_i,
    hreq_addr_i,
    hreq_mask_i,
    hreq_wdata_i,
    hreq_hart_i,
    hreq_is_hart_i,
    hnext_valid_i,
    hnext_op_i,
    hnext_size_i,
    hnext_addr_i,
    hnext_mask_i,
    hrsp_space_i,
    hrsp_valid_o,
    hrsp_status_o,
    hrsp_data_o,
    trc_bank_valid_o,
    trc_bank_op_o,
    trc_bank_row_o,
    trc_bank_hart_o,
    trc_bank_is_hart_o,
    trc_bank_src_o,
    trc_bank_rdata_o,
    trc_bank_wmask_o,
    trc_bank_wdata_o,
    tport_idle_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam SRCS = 7;
  localparam TPORT_SRCS = 3;
  localparam COST_W = 5;
  localparam COUNT_W = 4;
  localparam BEAT_W = 2;
  localparam BEAT_DW = 128;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;

  // ---------------------------------------------------------------- core data port
  input wire dreq_valid_i;
  output wire dreq_ready_o;
  input wire [NK_OP_W-1:0] dreq_op_i;
  input wire [NK_SIZE_W-1:0] dreq_size_i;
  input wire [NK_PADDR_W-1:0] dreq_addr_i;
  input wire [NK_WORD_W-1:0] dreq_wdata_i;
  input wire [NK_LOAD_ID_W-1:0] dreq_id_i;
  input wire dreq_check_i;
  output wire dreq_fault_o;
  output wire drsp_valid_o;
  output wire drsp_store_o;
  output wire [NK_LOAD_ID_W-1:0] drsp_id_o;
  output wire [NK_WORD_W-1:0] drsp_data_o;
  output wire drsp_err_o;
  output wire dgrant_o;
  output wire [NK_LOAD_ID_W-1:0] dgrant_id_o;

  // ---------------------------------------------------------------- refill port
  input wire ireq_valid_i;
  output wire ireq_ready_o;
  input wire [NK_PADDR_W-1:0] ireq_addr_i;
  output wire ireq_fault_o;
  output wire irsp_valid_o;
  output wire [BEAT_W-1:0] irsp_beat_o;
  output wire [BEAT_DW-1:0] irsp_data_o;
  output wire irsp_err_o;

  // ---------------------------------------------------------------- vector ports
  input wire vlreq_valid_i;
  output wire vlreq_ready_o;
  input wire vlreq_we_i;
  input wire [NK_PADDR_W-1:0] vlreq_addr_i;
  input wire [COUNT_W-1:0] vlreq_count_i;
  input wire [NK_BLOCK_BYTES-1:0] vlreq_mask_i;
  input wire [NK_BLOCK_W-1:0] vlreq_wdata_i;
  input wire [NK_VL_TAG_W-1:0] vlreq_tag_i;
  output wire vlreq_fault_o;
  output wire vlrsp_valid_o;
  output wire [NK_BLOCK_W-1:0] vlrsp_data_o;
  output wire vlgrant_o;
  output wire [NK_VL_TAG_W-1:0] vlgrant_tag_o;
  input wire vrreq_valid_i;
  output wire vrreq_ready_o;
  input wire [NK_OP_W-1:0] vrreq_op_i;
  input wire [NK_SIZE_W-1:0] vrreq_size_i;
  input wire [NK_PADDR_W-1:0] vrreq_addr_i;
  input wire [NK_BLOCK_BYTES-1:0] vrreq_mask_i;
  input wire [NK_BLOCK_W-1:0] vrreq_wdata_i;
  input wire [NK_VLSU_ID_W-1:0] vrreq_id_i;
  output wire vrreq_fault_o;
  output wire vrrsp_valid_o;
  output wire [NK_VLSU_ID_W-1:0] vrrsp_id_o;
  output wire vrrsp_store_o;
  output wire [BEAT_W-1:0] vrrsp_beat_o;
  output wire vrrsp_last_o;
  output wire [BEAT_DW-1:0] vrrsp_data_o;
  output wire vrrsp_err_o;

  // ---------------------------------------------------------------- NI request channel
  output wire tpreq_valid_o;
  input wire tpreq_ready_i;
  output wire [NK_SRC_W-1:0] tpreq_src_o;
  output wire [NK_TAG_W-1:0] tpreq_id_o;
  output wire [NK_OP_W-1:0] tpreq_op_o;
  output wire [NK_SIZE_W-1:0] tpreq_size_o;
  output wire [NK_PADDR_W-1:0] tpreq_addr_o;
  output wire [NK_BLOCK_BYTES-1:0] tpreq_mask_o;
  output wire [NK_BLOCK_W-1:0] tpreq_wdata_o;
  input wire tprsp_valid_i;
  output wire tprsp_ready_o;
  input wire [NK_SRC_W-1:0] tprsp_src_i;
  input wire [NK_TAG_W-1:0] tprsp_id_i;
  input wire tprsp_store_i;
  input wire [BEAT_W-1:0] tprsp_beat_i;
  input wire tprsp_last_i;
  input wire [BEAT_DW-1:0] tprsp_data_i;
  input wire tprsp_err_i;

  // ---------------------------------------------------------------- home queues
  input wire [NK_PARTS-1:0] hreq_valid_i;
  output wire [NK_PARTS-1:0] hreq_ready_o;
  input wire [NK_PARTS*NK_OP_W-1:0] hreq_op_i;
  input wire [NK_PARTS*NK_SIZE_W-1:0] hreq_size_i;
  input wire [NK_PARTS*NK_PADDR_W-1:0] hreq_addr_i;
  input wire [NK_PARTS*NK_BLOCK_BYTES-1:0] hreq_mask_i;
  input wire [NK_PARTS*NK_BLOCK_W-1:0] hreq_wdata_i;
  input wire [NK_PARTS*NK_HART_W-1:0] hreq_hart_i;
  input wire [NK_PARTS-1:0] hreq_is_hart_i;
  input wire [NK_PARTS-1:0] hnext_valid_i;
  input wire [NK_PARTS*NK_OP_W-1:0] hnext_op_i;
  input wire [NK_PARTS*NK_SIZE_W-1:0] hnext_size_i;
  input wire [NK_PARTS*NK_PADDR_W-1:0] hnext_addr_i;
  input wire [NK_PARTS*NK_BLOCK_BYTES-1:0] hnext_mask_i;
  input wire [NK_PARTS-1:0] hrsp_space_i;
  output wire [NK_PARTS-1:0] hrsp_valid_o;
  output wire [NK_PARTS*NK_STATUS_W-1:0] hrsp_status_o;
  output wire [NK_PARTS*NK_BLOCK_W-1:0] hrsp_data_o;

  // ---------------------------------------------------------------- bank trace
  output wire [NK_BANKS-1:0] trc_bank_valid_o;
  output wire [NK_BANKS*NK_OP_W-1:0] trc_bank_op_o;
  output wire [NK_BANKS*NK_ROW_W-1:0] trc_bank_row_o;
  output wire [NK_BANKS*NK_HART_W-1:0] trc_bank_hart_o;
  output wire [NK_BANKS-1:0] trc_bank_is_hart_o;
  output wire [NK_BANKS*NK_SRC_W-1:0] trc_bank_src_o;
  output wire [NK_BANKS*NK_WORD_W-1:0] trc_bank_rdata_o;
  output wire [NK_BANKS*NK_WORD_BYTES-1:0] trc_bank_wmask_o;
  output wire [NK_BANKS*NK_WORD_W-1:0] trc_bank_wdata_o;
  output wire tport_idle_o;

  genvar part;
  genvar bank;

  // ---------------------------------------------------------------- configuration
  function automatic [NK_CFG_W-1:0] cfg_reset;
    input [NK_PERM_W-1:0] open_perm;
    integer index;
    begin
      cfg_reset = {NK_CFG_W{1'b0}};
      cfg_reset[NK_CFG_P_WIN_LSB+NK_WIN_LIMIT_LSB+:NK_PAGE_W] = NK_RST_WIN0_LIMIT;
      cfg_reset[NK_CFG_P_WIN_LSB+NK_WIN_PERM_LSB+:NK_PERM_W] = open_perm;
      for (index = 0; index < NK_PARTS; index = index + 1) begin
        cfg_reset[index*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W] = NK_RST_WEIGHT;
        cfg_reset[index*NK_CFG_PART_W+NK_CFG_P_QUOTA_LSB+:NK_QUOTA_W]   = NK_RST_QUOTA;
      end
    end
  endfunction

  localparam [NK_CFG_W-1:0] CFG_RESET = cfg_reset({NK_PERM_W{1'b1}});

  // Window 0 of the reset table spans every page, the others none.
  function automatic [NK_PARTS*NK_WINDOWS*NK_LWIN_W-1:0] bounds_reset;
    input [NK_PERM_W-1:0] open_perm;
    integer index;
    begin
      bounds_reset = {(NK_PARTS * NK_WINDOWS * NK_LWIN_W) {1'b0}};
      for (index = 0; index < NK_PARTS * NK_WINDOWS; index = index + 1) begin
        bounds_reset[index*NK_LWIN_W+NK_LWIN_BASE_BELOW] = 1'b1;
      end
      for (index = 0; index < NK_PARTS; index = index + 1) begin
        bounds_reset[index*NK_WINDOWS*NK_LWIN_W+NK_LWIN_LIMIT_LSB+:NK_LWIN_LOW_W] =
            {NK_LWIN_LOW_W{1'b1}};
        bounds_reset[index*NK_WINDOWS*NK_LWIN_W+NK_LWIN_LIMIT_ABOVE] = 1'b1;
        bounds_reset[index*NK_WINDOWS*NK_LWIN_W+NK_LWIN_PERM_LSB+:NK_PERM_W] = open_perm;
      end
    end
  endfunction

  localparam [NK_PARTS*NK_WINDOWS*NK_LWIN_W-1:0] BOUNDS_RESET = bounds_reset({NK_PERM_W{1'b1}});

  // ---------------------------------------------------------------- configuration register
  // Only what this tile uses is registered: the block of its own partition,
  // every partition's weight, and every partition's windows reduced to this
  // tile memory, which the home checks and the local vector check need.
  wire [NK_PART_W-1:0] cfg_part = cfg_i[NK_CFG_TILE_PART_LSB+tile_id_i*NK_PART_W+:NK_PART_W];
  wire [NK_PARTS*NK_WINDOWS*NK_LWIN_W-1:0] cfg_bounds;

  reg [NK_PART_W-1:0] own_part_q;
  reg [NK_CFG_PART_W-1:0] own_cfg_q;
  reg [NK_PARTS*NK_WEIGHT_W-1:0] weight_q;
  reg [NK_PARTS*NK_WINDOWS*NK_LWIN_W-1:0] bounds_q;
  reg run_q;
  integer weight_part;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_part_q <= {NK_PART_W{1'b0}};
      own_cfg_q  <= CFG_RESET[NK_CFG_PART_W-1:0];
      weight_q   <= {NK_PARTS{NK_RST_WEIGHT}};
      bounds_q   <= BOUNDS_RESET;
      run_q      <= 1'b0;
    end else begin
      own_part_q <= cfg_part;
      own_cfg_q  <= cfg_i[cfg_part*NK_CFG_PART_W+:NK_CFG_PART_W];
      for (weight_part = 0; weight_part < NK_PARTS; weight_part = weight_part + 1) begin
        weight_q[weight_part*NK_WEIGHT_W+:NK_WEIGHT_W] <=
            cfg_i[weight_part*NK_CFG_PART_W+NK_CFG_P_WEIGHT_LSB+:NK_WEIGHT_W];
      end
      bounds_q <= cfg_bounds;
      run_q    <= 1'b1;
    end
  end

  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_bound
      nk_smem_win_bound u_bound (
          .cfg_part_i(cfg_i[part*NK_CFG_PART_W+:NK_CFG_PART_W]),
          .tile_id_i (tile_id_i),
          .bounds_o  (cfg_bounds[part*NK_WINDOWS*NK_LWIN_W+:NK_WINDOWS*NK_LWIN_W])
      );
    end
  endgenerate

  wire [NK_PART_W-1:0] own_part = own_part_q;
  wire [NK_CFG_PART_W-1:0] cfg_own = own_cfg_q;
  wire [NK_WINDOWS*NK_LWIN_W-1:0] own_bounds =
      bounds_q[own_part_q*NK_WINDOWS*NK_LWIN_W+:NK_WINDOWS*NK_LWIN_W];
  wire [NK_PARTS*NK_WEIGHT_W-1:0] weights = weight_q;

  // ---------------------------------------------------------------- tile port
  wire [TPORT_SRCS-1:0] tp_valid;
  wire [TPORT_SRCS*NK_BANKS-1:0] tp_want;
  wire [TPORT_SRCS*NK_BANKS*NK_ROW_W-1:0] tp_row;
  wire [TPORT_SRCS*COST_W-1:0] tp_cost;
  wire [TPORT_SRCS*NK_OP_W-1:0] tp_op;
  wire [TPORT_SRCS*NK_BANKS*NK_WORD_BYTES-1:0] tp_mask;
  wire [TPORT_SRCS*NK_BANKS*NK_WORD_W-1:0] tp_wdata;
  wire [SRCS-1:0] grant;
  wire [NK_BANKS*NK_WORD_W-1:0] bank_rsp;

  nk_smem_tport u_tport (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .run_i        (run_q),
      .tile_id_i    (tile_id_i),
      .cfg_own_i    (cfg_own),
      .own_bounds_i (own_bounds),
      .dreq_valid_i (dreq_valid_i),
      .dreq_ready_o (dreq_ready_o),
      .dreq_op_i    (dreq_op_i),
      .dreq_size_i  (dreq_size_i),
      .dreq_addr_i  (dreq_addr_i),
      .dreq_wdata_i (dreq_wdata_i),
      .dreq_id_i    (dreq_id_i),
      .dreq_check_i (dreq_check_i),
      .dreq_fault_o (dreq_fault_o),
      .drsp_valid_o (drsp_valid_o),
      .drsp_store_o (drsp_store_o),
      .drsp_id_o    (drsp_id_o),
      .drsp_data_o  (drsp_data_o),
      .drsp_err_o   (drsp_err_o),
      .dgrant_o     (dgrant_o),
      .dgrant_id_o  (dgrant_id_o),
      .ireq_valid_i (ireq_valid_i),
      .ireq_ready_o (ireq_ready_o),
      .ireq_addr_i  (ireq_addr_i),
      .ireq_fault_o (ireq_fault_o),
      .irsp_valid_o (irsp_valid_o),
      .irsp_beat_o  (irsp_beat_o),
      .irsp_data_o  (irsp_data_o),
      .irsp_err_o   (irsp_err_o),
      .vlreq_valid_i(vlreq_valid_i),
      .vlreq_ready_o(vlreq_ready_o),
      .vlreq_we_i   (vlreq_we_i),
      .vlreq_addr_i (vlreq_addr_i),
      .vlreq_count_i(vlreq_count_i),
      .vlreq_mask_i (vlreq_mask_i),
      .vlreq_wdata_i(vlreq_wdata_i),
      .vlreq_tag_i  (vlreq_tag_i),
      .vlreq_fault_o(vlreq_fault_o),
      .vlrsp_valid_o(vlrsp_valid_o),
      .vlrsp_data_o (vlrsp_data_o),
      .vlgrant_o    (vlgrant_o),
      .vlgrant_tag_o(vlgrant_tag_o),
      .vrreq_valid_i(vrreq_valid_i),
      .vrreq_ready_o(vrreq_ready_o),
      .vrreq_op_i   (vrreq_op_i),
      .vrreq_size_i (vrreq_size_i),
      .vrreq_addr_i (vrreq_addr_i),
      .vrreq_mask_i (vrreq_mask_i),
      .vrreq_wdata_i(vrreq_wdata_i),
      .vrreq_id_i   (vrreq_id_i),
      .vrreq_fault_o(vrreq_fault_o),
      .vrrsp_valid_o(vrrsp_valid_o),
      .vrrsp_id_o   (vrrsp_id_o),
      .vrrsp_store_o(vrrsp_store_o),
      .vrrsp_beat_o (vrrsp_beat_o),
      .vrrsp_last_o (vrrsp_last_o),
      .vrrsp_data_o (vrrsp_data_o),
      .vrrsp_err_o  (vrrsp_err_o),
      .tpreq_valid_o(tpreq_valid_o),
      .tpreq_ready_i(tpreq_ready_i),
      .tpreq_src_o  (tpreq_src_o),
      .tpreq_id_o   (tpreq_id_o),
      .tpreq_op_o   (tpreq_op_o),
      .tpreq_size_o (tpreq_size_o),
      .tpreq_addr_o (tpreq_addr_o),
      .tpreq_mask_o (tpreq_mask_o),
      .tpreq_wdata_o(tpreq_wdata_o),
      .tprsp_valid_i(tprsp_valid_i),
      .tprsp_ready_o(tprsp_ready_o),
      .tprsp_src_i  (tprsp_src_i),
      .tprsp_id_i   (tprsp_id_i),
      .tprsp_store_i(tprsp_store_i),
      .tprsp_beat_i (tprsp_beat_i),
      .tprsp_last_i (tprsp_last_i),
      .tprsp_data_i (tprsp_data_i),
      .tprsp_err_i  (tprsp_err_i),
      .src_valid_o  (tp_valid),
      .src_want_o   (tp_want),
      .src_row_o    (tp_row),
      .src_cost_o   (tp_cost),
      .src_op_o     (tp_op),
      .src_mask_o   (tp_mask),
      .src_wdata_o  (tp_wdata),
      .grant_i      (grant[TPORT_SRCS-1:0]),
      .bank_rsp_i   (bank_rsp),
      .idle_o       (tport_idle_o)
  );

  // ---------------------------------------------------------------- home requests
  wire [                       NK_PARTS-1:0] home_valid;
  wire [                       NK_PARTS-1:0] home_blocked;
  wire [              NK_PARTS*NK_BANKS-1:0] home_want;
  wire [     NK_PARTS*NK_BANKS*NK_ROW_W-1:0] home_row;
  wire [                NK_PARTS*COST_W-1:0] home_cost;
  wire [NK_PARTS*NK_BANKS*NK_WORD_BYTES-1:0] home_mask;
  wire [                NK_PARTS*NK_OP_W-1:0] home_op;
  wire [                       NK_PARTS-1:0] home_cancel;

  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_home
      wire [NK_WINDOWS*NK_LWIN_W-1:0] bounds = bounds_q[part*NK_WINDOWS*NK_LWIN_W+:NK_WINDOWS*NK_LWIN_W];
      wire [NK_BANKS-1:0] head_want;
      wire [NK_BANKS*NK_WORD_BYTES-1:0] head_masks;
      wire [COST_W-1:0] head_cost;
      wire head_blocked;
      wire [NK_BANKS-1:0] next_want;
      wire [NK_BANKS*NK_WORD_BYTES-1:0] next_masks;
      wire [COST_W-1:0] next_cost;
      wire next_blocked;
      wire unused_next = &{1'b0, next_masks};

      nk_smem_home_dec u_head (
          .tile_id_i(tile_id_i),
          .bounds_i (bounds),
          .op_i     (hreq_op_i[part*NK_OP_W+:NK_OP_W]),
          .size_i   (hreq_size_i[part*NK_SIZE_W+:NK_SIZE_W]),
          .addr_i   (hreq_addr_i[part*NK_PADDR_W+:NK_PADDR_W]),
          .mask_i   (hreq_mask_i[part*NK_BLOCK_BYTES+:NK_BLOCK_BYTES]),
          .want_o   (head_want),
          .masks_o  (head_masks),
          .cost_o   (head_cost),
          .blocked_o(head_blocked)
      );

      nk_smem_home_dec u_next (
          .tile_id_i(tile_id_i),
          .bounds_i (bounds),
          .op_i     (hnext_op_i[part*NK_OP_W+:NK_OP_W]),
          .size_i   (hnext_size_i[part*NK_SIZE_W+:NK_SIZE_W]),
          .addr_i   (hnext_addr_i[part*NK_PADDR_W+:NK_PADDR_W]),
          .mask_i   (hnext_mask_i[part*NK_BLOCK_BYTES+:NK_BLOCK_BYTES]),
          .want_o   (next_want),
          .masks_o  (next_masks),
          .cost_o   (next_cost),
          .blocked_o(next_blocked)
      );

      // The NI holds its queue head until the handshake, so the decode of a
      // request is registered and the bank sees it one cycle after it first
      // appears, with no path from request fields to a ready. In the cycle
      // the head is taken, the entry behind it is decoded instead, so a queue
      // keeps one request a cycle moving.
      wire taken = hreq_ready_o[part];
      reg seen_q;
      reg blocked_q;
      reg [NK_BANKS-1:0] want_q;
      reg [NK_ROW_W-1:0] row_q;
      reg [COST_W-1:0] cost_q;
      reg [NK_OP_W-1:0] op_q;
      reg space_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          seen_q    <= 1'b0;
          blocked_q <= 1'b0;
          want_q    <= {NK_BANKS{1'b0}};
          row_q     <= {NK_ROW_W{1'b0}};
          cost_q    <= {COST_W{1'b0}};
          op_q      <= NK_OP_READ;
        end else if (taken) begin
          seen_q    <= hnext_valid_i[part];
          blocked_q <= next_blocked;
          want_q    <= next_want;
          row_q     <= hnext_addr_i[part*NK_PADDR_W+NK_ROW_LSB+:NK_ROW_W];
          cost_q    <= next_cost;
          op_q      <= hnext_op_i[part*NK_OP_W+:NK_OP_W];
        end else begin
          seen_q    <= hreq_valid_i[part];
          blocked_q <= head_blocked;
          want_q    <= head_want;
          row_q     <= hreq_addr_i[part*NK_PADDR_W+NK_ROW_LSB+:NK_ROW_W];
          cost_q    <= head_cost;
          op_q      <= hreq_op_i[part*NK_OP_W+:NK_OP_W];
        end
      end

      // The arbiter sees the response space of the last cycle, which keeps
      // hrsp_space_i off its grant path. A grant made in the cycle the space
      // runs out is withdrawn below: the head stays, its banks are not
      // accessed and the arbiter charges it like any other grant.
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          space_q <= 1'b0;
        end else begin
          space_q <= hrsp_space_i[part];
        end
      end

      assign home_cancel[part] = grant[TPORT_SRCS+part] && !hrsp_space_i[part];
      assign home_blocked[part] = blocked_q;
      assign home_valid[part] = run_q && seen_q && space_q && !blocked_q;
      assign home_want[part*NK_BANKS+:NK_BANKS] = want_q;
      assign home_row[part*NK_BANKS*NK_ROW_W+:NK_BANKS*NK_ROW_W] = {NK_BANKS{row_q}};
      assign home_cost[part*COST_W+:COST_W] = cost_q;
      assign home_op[part*NK_OP_W+:NK_OP_W] = op_q;
      assign home_mask[part*NK_BANKS*NK_WORD_BYTES+:NK_BANKS*NK_WORD_BYTES] = head_masks;

      // A blocked request is taken at once, changes no memory and is
      // answered with ACCESS in the same slot as a granted one.
      assign hreq_ready_o[part] = run_q && seen_q && hrsp_space_i[part]
                                && (blocked_q || grant[TPORT_SRCS+part]);
    end
  endgenerate

  // ---------------------------------------------------------------- arbitration
  wire [              NK_BANKS-1:0] bank_busy;
  wire [              NK_BANKS-1:0] bank_hold;
  wire [     NK_BANKS*NK_ROW_W-1:0] bank_hold_row;
  wire [              NK_BANKS-1:0] g_valid;
  wire [     NK_BANKS*NK_ROW_W-1:0] g_row;
  wire [      NK_BANKS*NK_OP_W-1:0] g_op;
  wire [NK_BANKS*NK_WORD_BYTES-1:0] g_mask;
  wire [    NK_BANKS*NK_WORD_W-1:0] g_wdata;
  wire [    NK_BANKS*NK_HART_W-1:0] g_hart;
  wire [              NK_BANKS-1:0] g_is_hart;
  wire [     NK_BANKS*NK_SRC_W-1:0] g_src;

  nk_smem_arb u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .own_part_i     (own_part),
      .weight_i       (weights),
      .src_valid_i    ({home_valid, tp_valid}),
      .src_want_i     ({home_want, tp_want}),
      .src_row_i      ({home_row, tp_row}),
      .src_cost_i     ({home_cost, tp_cost}),
      .src_op_i       ({home_op, tp_op}),
      .src_mask_i     ({home_mask, tp_mask}),
      .src_wdata_i    ({hreq_wdata_i, tp_wdata}),
      .src_hart_i     ({hreq_hart_i, {TPORT_SRCS{tile_id_i}}}),
      .src_is_hart_i  ({hreq_is_hart_i, {TPORT_SRCS{1'b1}}}),
      .bank_busy_i    (bank_busy),
      .bank_hold_i    (bank_hold),
      .bank_hold_row_i(bank_hold_row),
      .grant_o        (grant),
      .g_valid_o      (g_valid),
      .g_row_o        (g_row),
      .g_op_o         (g_op),
      .g_mask_o       (g_mask),
      .g_wdata_o      (g_wdata),
      .g_hart_o       (g_hart),
      .g_is_hart_o    (g_is_hart),
      .g_src_o        (g_src)
  );

  // ---------------------------------------------------------------- banks
  reg [NK_BANKS-1:0] bank_valid;

  always @* begin : withdrawn_grants
    integer index;
    bank_valid = g_valid;
    for (index = 0; index < NK_PARTS; index = index + 1) begin
      if (home_cancel[index]) begin
        bank_valid = bank_valid & ~home_want[index*NK_BANKS+:NK_BANKS];
      end
    end
  end

  wire [              NK_BANKS-1:0] amo_valid;
  wire [      NK_BANKS*NK_OP_W-1:0] amo_op;
  wire [NK_BANKS*NK_WORD_BYTES-1:0] amo_mask;
  wire [    NK_BANKS*NK_WORD_W-1:0] amo_old;
  wire [    NK_BANKS*NK_WORD_W-1:0] amo_arg;
  wire [             NK_WORD_W-1:0] amo_result;

  nk_smem_amo u_amo (
      .amo_i   (amo_valid),
      .op_i    (amo_op),
      .mask_i  (amo_mask),
      .old_i   (amo_old),
      .arg_i   (amo_arg),
      .result_o(amo_result)
  );

  generate
    for (bank = 0; bank < NK_BANKS; bank = bank + 1) begin : g_bank
      nk_smem_bank u_bank (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .g_valid_i    (bank_valid[bank]),
          .g_row_i      (g_row[bank*NK_ROW_W+:NK_ROW_W]),
          .g_op_i       (g_op[bank*NK_OP_W+:NK_OP_W]),
          .g_mask_i     (g_mask[bank*NK_WORD_BYTES+:NK_WORD_BYTES]),
          .g_wdata_i    (g_wdata[bank*NK_WORD_W+:NK_WORD_W]),
          .g_hart_i     (g_hart[bank*NK_HART_W+:NK_HART_W]),
          .g_is_hart_i  (g_is_hart[bank]),
          .g_src_i      (g_src[bank*NK_SRC_W+:NK_SRC_W]),
          .busy_o       (bank_busy[bank]),
          .hold_valid_o (bank_hold[bank]),
          .hold_row_o   (bank_hold_row[bank*NK_ROW_W+:NK_ROW_W]),
          .amo_o        (amo_valid[bank]),
          .amo_op_o     (amo_op[bank*NK_OP_W+:NK_OP_W]),
          .amo_mask_o   (amo_mask[bank*NK_WORD_BYTES+:NK_WORD_BYTES]),
          .amo_old_o    (amo_old[bank*NK_WORD_W+:NK_WORD_W]),
          .amo_arg_o    (amo_arg[bank*NK_WORD_W+:NK_WORD_W]),
          .amo_result_i (amo_result),
          .rsp_word_o   (bank_rsp[bank*NK_WORD_W+:NK_WORD_W]),
          .trc_valid_o  (trc_bank_valid_o[bank]),
          .trc_op_o     (trc_bank_op_o[bank*NK_OP_W+:NK_OP_W]),
          .trc_row_o    (trc_bank_row_o[bank*NK_ROW_W+:NK_ROW_W]),
          .trc_hart_o   (trc_bank_hart_o[bank*NK_HART_W+:NK_HART_W]),
          .trc_is_hart_o(trc_bank_is_hart_o[bank]),
          .trc_src_o    (trc_bank_src_o[bank*NK_SRC_W+:NK_SRC_W]),
          .trc_rdata_o  (trc_bank_rdata_o[bank*NK_WORD_W+:NK_WORD_W]),
          .trc_wmask_o  (trc_bank_wmask_o[bank*NK_WORD_BYTES+:NK_WORD_BYTES]),
          .trc_wdata_o  (trc_bank_wdata_o[bank*NK_WORD_W+:NK_WORD_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- home responses
  generate
    for (part = 0; part < NK_PARTS; part = part + 1) begin : g_hrsp
      reg                      p1_valid_q;
      reg                      p2_valid_q;
      reg                      p1_blocked_q;
      reg                      p2_blocked_q;
      reg     [  NK_BANKS-1:0] p1_banks_q;
      reg     [  NK_BANKS-1:0] p2_banks_q;
      reg     [NK_BLOCK_W-1:0] lanes;
      integer                  lane;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          p1_valid_q   <= 1'b0;
          p2_valid_q   <= 1'b0;
          p1_blocked_q <= 1'b0;
          p2_blocked_q <= 1'b0;
          p1_banks_q   <= {NK_BANKS{1'b0}};
          p2_banks_q   <= {NK_BANKS{1'b0}};
        end else begin
          p1_valid_q <= hreq_ready_o[part];
          p2_valid_q <= p1_valid_q;
          p1_blocked_q <= home_blocked[part];
          p2_blocked_q <= p1_blocked_q;
          p1_banks_q <= home_blocked[part] ? {NK_BANKS{1'b0}} : home_want[part*NK_BANKS+:NK_BANKS];
          p2_banks_q <= p1_banks_q;
        end
      end

      always @* begin
        for (lane = 0; lane < NK_BANKS; lane = lane + 1) begin
          lanes[lane*NK_WORD_W+:NK_WORD_W] = p2_banks_q[lane] ? bank_rsp[lane*NK_WORD_W+:NK_WORD_W]
                                                             : {NK_WORD_W{1'b0}};
        end
      end

      assign hrsp_valid_o[part] = p2_valid_q;
      assign hrsp_status_o[part*NK_STATUS_W+:NK_STATUS_W] = p2_blocked_q ? NK_ST_ACCESS : NK_ST_OK;
      assign hrsp_data_o[part*NK_BLOCK_W+:NK_BLOCK_W] = lanes;
    end
  endgenerate

endmodule
