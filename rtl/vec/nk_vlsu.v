// ============================================================================
// nk_vlsu.v : vector load/store unit
// ============================================================================

module nk_vlsu (
    clk_i,
    rst_ni,
    tile_id_i,
    cfg_i,
    pmp_cfg_i,
    pmp_addr_i,
    priv_u_i,
    hold_i,
    core_st_pending_i,
    ck_valid_i,
    ck_ready_o,
    ck_store_i,
    ck_mode_i,
    ck_eew_i,
    ck_base_i,
    ck_stride_i,
    ck_vstart_i,
    ck_evl_i,
    vm_chk_valid_o,
    vm_chk_fault_o,
    vm_chk_cause_o,
    vm_chk_tval_o,
    vm_chk_elem_o,
    vm_chk_trim_o,
    vm_ld_pending_o,
    vm_st_pending_o,
    vm_ld_lo_o,
    vm_ld_hi_o,
    vm_busy_o,
    lx_valid_i,
    lx_ready_o,
    lx_slot_i,
    lx_vreg_i,
    lx_vm_i,
    lx_layout_i,
    lx_avail_i,
    lx_prog_o,
    lx_done_o,
    vlreq_valid_o,
    vlreq_ready_i,
    vlreq_we_o,
    vlreq_addr_o,
    vlreq_count_o,
    vlreq_mask_o,
    vlreq_wdata_o,
    vlreq_fault_i,
    vlrsp_valid_i,
    vlrsp_data_i,
    vrreq_valid_o,
    vrreq_ready_i,
    vrreq_op_o,
    vrreq_size_o,
    vrreq_addr_o,
    vrreq_mask_o,
    vrreq_wdata_o,
    vrreq_id_o,
    vrreq_fault_i,
    vrrsp_valid_i,
    vrrsp_id_i,
    vrrsp_store_i,
    vrrsp_beat_i,
    vrrsp_last_i,
    vrrsp_data_i,
    vrrsp_err_i,
    ls_rd_valid_o,
    ls_rd_ready_i,
    ls_rd_addr_o,
    ls_rd_data_valid_i,
    ls_rd_data_ready_o,
    ls_rd_data_i,
    ls_wr_valid_o,
    ls_wr_ready_i,
    ls_wr_addr_o,
    ls_wr_data_o,
    ls_wr_be_o,
    ls_wr_done_i
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"
  `include "nk_vec.vh"

  // ---------------------------------------------------------------- geometry
  localparam WORD_ADDR_W = NK_PADDR_W - NK_BANK_LSB;
  localparam BLK_ADDR_W = NK_PADDR_W - NK_BLOCK_LSB;
  localparam GROUP_BYTES = NK_GROUP_W / 8;
  localparam GROUP_LSB = 5;
  localparam GROUPS_W = 5;
  localparam BOFF_W = 10;
  localparam WIN_WORDS = 5;
  localparam WIN_W = WIN_WORDS * NK_WORD_W;
  localparam WIN_BYTES = WIN_WORDS * NK_WORD_BYTES;
  localparam MASK_W = NK_VLEN;
  localparam PMP_W = 304;

  // ---------------------------------------------------------------- queues
  localparam QD = NK_VQ_DEPTH;
  localparam QP_W = 3;
  localparam WF_DEPTH = 8;
  localparam WF_W = 3;
  localparam TF_DEPTH = 4;
  localparam TF_W = 2;
  localparam REL_W = 5;

  // ---------------------------------------------------------------- access modes
  localparam [2:0] MODE_FF = 3'd5;

  // ---------------------------------------------------------------- token kinds
  localparam [1:0] TK_GROUP = 2'd0;
  localparam [1:0] TK_MASK0 = 2'd1;
  localparam [1:0] TK_MASK1 = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire [63:0] pmp_cfg_i;
  input wire [PMP_W-1:0] pmp_addr_i;
  input wire priv_u_i;
  input wire hold_i;
  input wire core_st_pending_i;
  input wire ck_valid_i;
  output wire ck_ready_o;
  input wire ck_store_i;
  input wire [2:0] ck_mode_i;
  input wire [1:0] ck_eew_i;
  input wire [63:0] ck_base_i;
  input wire [63:0] ck_stride_i;
  input wire [NK_VSTART_W-1:0] ck_vstart_i;
  input wire [NK_VL_W-1:0] ck_evl_i;
  output wire vm_chk_valid_o;
  output wire vm_chk_fault_o;
  output wire [3:0] vm_chk_cause_o;
  output wire [NK_PADDR_W-1:0] vm_chk_tval_o;
  output wire [NK_VSTART_W-1:0] vm_chk_elem_o;
  output wire vm_chk_trim_o;
  output wire vm_ld_pending_o;
  output wire vm_st_pending_o;
  output wire [NK_PADDR_W-1:0] vm_ld_lo_o;
  output wire [NK_PADDR_W-1:0] vm_ld_hi_o;
  output wire vm_busy_o;
  input wire lx_valid_i;
  output wire lx_ready_o;
  input wire lx_slot_i;
  input wire [4:0] lx_vreg_i;
  input wire lx_vm_i;
  input wire [8*3-1:0] lx_layout_i;
  input wire [2*GROUPS_W-1:0] lx_avail_i;
  output wire [2*GROUPS_W-1:0] lx_prog_o;
  output wire [1:0] lx_done_o;
  output wire vlreq_valid_o;
  input wire vlreq_ready_i;
  output wire vlreq_we_o;
  output wire [NK_PADDR_W-1:0] vlreq_addr_o;
  output wire [3:0] vlreq_count_o;
  output wire [NK_BLOCK_BYTES-1:0] vlreq_mask_o;
  output wire [NK_BLOCK_W-1:0] vlreq_wdata_o;
  input wire vlreq_fault_i;
  input wire vlrsp_valid_i;
  input wire [NK_BLOCK_W-1:0] vlrsp_data_i;
  output wire vrreq_valid_o;
  input wire vrreq_ready_i;
  output wire [NK_OP_W-1:0] vrreq_op_o;
  output wire [NK_SIZE_W-1:0] vrreq_size_o;
  output wire [NK_PADDR_W-1:0] vrreq_addr_o;
  output wire [NK_BLOCK_BYTES-1:0] vrreq_mask_o;
  output wire [NK_BLOCK_W-1:0] vrreq_wdata_o;
  output wire [NK_VLSU_ID_W-1:0] vrreq_id_o;
  input wire vrreq_fault_i;
  input wire vrrsp_valid_i;
  input wire [NK_VLSU_ID_W-1:0] vrrsp_id_i;
  input wire vrrsp_store_i;
  input wire [1:0] vrrsp_beat_i;
  input wire vrrsp_last_i;
  input wire [127:0] vrrsp_data_i;
  input wire vrrsp_err_i;
  output wire ls_rd_valid_o;
  input wire ls_rd_ready_i;
  output wire [NK_VRF_ADDR_W-1:0] ls_rd_addr_o;
  input wire ls_rd_data_valid_i;
  output wire ls_rd_data_ready_o;
  input wire [NK_GROUP_W-1:0] ls_rd_data_i;
  output wire ls_wr_valid_o;
  input wire ls_wr_ready_i;
  output wire [NK_VRF_ADDR_W-1:0] ls_wr_addr_o;
  output wire [NK_GROUP_W-1:0] ls_wr_data_o;
  output wire [GROUP_BYTES-1:0] ls_wr_be_o;
  input wire ls_wr_done_i;


  // ==========================================================================
  // Group enables
  // ==========================================================================

  // Byte b of group g is enabled when its element lies in [vstart, evl) and,
  // for a masked access, its mask bit is set.
  function automatic [GROUP_BYTES-1:0] group_enables;
    input [3:0] g;
    input [1:0] eew;
    input [BOFF_W-1:0] lob;
    input [BOFF_W-1:0] hib;
    input unmasked;
    input [MASK_W-1:0] mask;
    reg [BOFF_W-1:0] pos;
    reg [GROUP_BYTES-1:0] bits;
    integer b;
    begin
      bits = mask[({g, 5'd0}>>eew)+:GROUP_BYTES];
      for (b = 0; b < GROUP_BYTES; b = b + 1) begin
        pos = {1'b0, g, 5'd0} + b[BOFF_W-1:0];
        group_enables[b] = (pos >= lob) && (pos < hib) && (unmasked || bits[b>>eew]);
      end
    end
  endfunction

  // layout of the register that holds group g
  function automatic [2:0] reg_layout;
    input [8*3-1:0] layouts;
    input [2:0] r;
    begin
      reg_layout = layouts[3*r+:3];
    end
  endfunction

  // ==========================================================================
  // Instruction queue
  // ==========================================================================

  reg [QD-1:0] q_store;
  reg [1:0] q_eew[0:QD-1];
  reg [NK_PADDR_W-1:0] q_base[0:QD-1];
  reg [NK_VSTART_W-1:0] q_vstart[0:QD-1];
  reg [NK_VL_W-1:0] q_evl[0:QD-1];
  reg [QD-1:0] q_checked;
  reg [QD-1:0] q_fault;
  reg [NK_VSTART_W-1:0] q_elem[0:QD-1];
  reg [QD-1:0] q_local;

  reg [QP_W-1:0] q_head_q;
  reg [QP_W-1:0] q_tail_q;
  reg [QP_W:0] q_count_q;
  reg [QP_W-1:0] q_exec_q;
  reg [QP_W-1:0] q_chk_q;
  reg [QP_W:0] q_pend_q;
  reg [QP_W:0] ld_count_q;
  reg [QP_W:0] st_count_q;

  wire chk_ready;
  wire chk_busy;
  wire res_valid;
  wire res_fault;
  wire [3:0] res_cause;
  wire [NK_PADDR_W-1:0] res_tval;
  wire [NK_VSTART_W-1:0] res_elem;
  wire res_local;

  // A check starts only once every scalar store of the core is acknowledged,
  // so the instruction retires after the stores older than it are done.
  wire ck_room = (q_count_q < QD) && !core_st_pending_i;

  assign ck_ready_o = chk_ready && ck_room;
  wire ck_take = ck_valid_i && ck_ready_o;

  nk_vlsu_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tile_id_i   (tile_id_i),
      .cfg_i       (cfg_i),
      .pmp_cfg_i   (pmp_cfg_i),
      .pmp_addr_i  (pmp_addr_i),
      .priv_u_i    (priv_u_i),
      .hold_i      (hold_i),
      .req_valid_i (ck_valid_i && ck_room),
      .req_ready_o (chk_ready),
      .req_store_i (ck_store_i),
      .req_eew_i   (ck_eew_i),
      .req_base_i  (ck_base_i),
      .req_vstart_i(ck_vstart_i),
      .req_evl_i   (ck_evl_i),
      .busy_o      (chk_busy),
      .res_valid_o (res_valid),
      .res_fault_o (res_fault),
      .res_cause_o (res_cause),
      .res_tval_o  (res_tval),
      .res_elem_o  (res_elem),
      .res_local_o (res_local)
  );

  // A fault-only-first load traps only at element 0. A later fault trims vl
  // to the faulting element instead, and the load stops there.
  reg  chk_ff_q;
  wire chk_trim = res_fault && chk_ff_q && (res_elem != {NK_VSTART_W{1'b0}});

  assign vm_chk_valid_o = res_valid;
  assign vm_chk_fault_o = res_fault && !chk_trim;
  assign vm_chk_trim_o  = chk_trim;
  assign vm_chk_cause_o = res_cause;
  assign vm_chk_tval_o  = res_tval;
  assign vm_chk_elem_o  = res_elem;

  // ==========================================================================
  // Load range for the ordering rules
  // ==========================================================================

  // The range covers every load accepted since vm_ld_pending_o last fell,
  // which is a superset of the pending loads.
  reg ld_new_q;
  reg [NK_PADDR_W-1:0] ld_new_lo_q;
  reg [NK_PADDR_W-1:0] ld_new_hi_q;
  reg [NK_PADDR_W-1:0] ld_lo_q;
  reg [NK_PADDR_W-1:0] ld_hi_q;
  reg ld_range_q;

  wire [12:0] ck_lob = {4'd0, ck_vstart_i} << ck_eew_i;
  wire [12:0] ck_hib = {3'd0, ck_evl_i} << ck_eew_i;
  wire [NK_PADDR_W-1:0] ck_lo = ck_base_i[NK_PADDR_W-1:0] + {27'd0, ck_lob};
  wire [NK_PADDR_W-1:0] ck_hi = ck_base_i[NK_PADDR_W-1:0] + {27'd0, ck_hib} - 1'b1;

  assign vm_ld_pending_o = ld_count_q != 0;
  assign vm_st_pending_o = st_count_q != 0;
  assign vm_ld_lo_o      = ld_range_q ? ld_lo_q : {NK_PADDR_W{1'b0}};
  assign vm_ld_hi_o      = ld_range_q ? ld_hi_q : {NK_PADDR_W{1'b1}};
  assign vm_busy_o       = (q_count_q != 0) || chk_busy;

  // ==========================================================================
  // Execution slots
  // ==========================================================================

  // Two instructions may execute at once: the older drains its last groups
  // while the younger generates, so back-to-back accesses leave no gap.
  reg [1:0] xs_valid_q;
  reg [1:0] xs_store_q;
  reg [1:0] xs_local_q;
  reg [1:0] xs_unmasked_q;
  reg [8*3-1:0] xs_layout_q[0:1];
  reg [1:0] xs_eew_q[0:1];
  reg [4:0] xs_vreg_q[0:1];
  reg [BOFF_W-1:0] xs_lob_q[0:1];
  reg [BOFF_W-1:0] xs_hib_q[0:1];
  reg [GROUPS_W-1:0] xs_g0_q[0:1];
  reg [GROUPS_W-1:0] xs_gend_q[0:1];
  reg [GROUPS_W-1:0] xs_cnt_q[0:1];
  reg [WORD_ADDR_W-1:0] xs_lo_w_q[0:1];
  reg [WORD_ADDR_W-1:0] xs_hi_w_q[0:1];
  reg [1:0] xs_flushed_q;
  reg xs_old_q;

  wire xs_young = !xs_old_q;

  // ==========================================================================
  // Preparation of the next instruction
  // ==========================================================================

  reg prep_valid_q;
  reg [QP_W-1:0] prep_idx_q;
  reg [BOFF_W-1:0] prep_lob_q;
  reg [BOFF_W-1:0] prep_hib_q;
  reg [GROUPS_W-1:0] prep_g0_q;
  reg [GROUPS_W-1:0] prep_gend_q;
  reg [NK_PADDR_W-1:0] prep_ag_q;
  reg [WORD_ADDR_W-1:0] prep_lo_w;
  reg [WORD_ADDR_W-1:0] prep_hi_w;

  wire [NK_VL_W-1:0] pe_evl = q_fault[q_exec_q] ? {1'b0, q_elem[q_exec_q]} : q_evl[q_exec_q];
  // Byte offsets stay below 512 for every legal access, so they are taken
  // modulo 1024 once an access with vstart past its end is set aside.
  wire pe_empty = {1'b0, q_vstart[q_exec_q]} >= pe_evl;
  wire [BOFF_W-1:0] pe_lob = {1'b0, q_vstart[q_exec_q]} << q_eew[q_exec_q];
  wire [BOFF_W-1:0] pe_hib = pe_empty ? pe_lob : pe_evl << q_eew[q_exec_q];
  wire [GROUPS_W-1:0] pe_g0 = pe_lob[BOFF_W-1:GROUP_LSB];
  wire [GROUPS_W-1:0] pe_gend = pe_empty ? pe_g0
                              : pe_hib[BOFF_W-1:GROUP_LSB] + {4'd0, pe_hib[GROUP_LSB-1:0] != 5'd0};
  wire [NK_PADDR_W-1:0] pe_base = q_base[q_exec_q];
  wire [NK_PADDR_W-1:0] pe_last = pe_base - 1'b1;
  wire pe_lo_carry = ({1'b0, pe_base[2:0]} + {1'b0, pe_lob[2:0]}) > 4'd7;
  wire pe_hi_carry = ({1'b0, pe_last[2:0]} + {1'b0, pe_hib[2:0]}) > 4'd7;
  wire [WORD_ADDR_W-1:0] pe_lo_w = pe_base[NK_PADDR_W-1:NK_BANK_LSB]
                                 + {{(WORD_ADDR_W - 7) {1'b0}}, pe_lob[BOFF_W-1:NK_BANK_LSB]}
                                 + {{(WORD_ADDR_W - 1) {1'b0}}, pe_lo_carry};
  wire [WORD_ADDR_W-1:0] pe_hi_w = pe_last[NK_PADDR_W-1:NK_BANK_LSB]
                                 + {{(WORD_ADDR_W - 7) {1'b0}}, pe_hib[BOFF_W-1:NK_BANK_LSB]}
                                 + {{(WORD_ADDR_W - 1) {1'b0}}, pe_hi_carry};
  wire prep_want = !prep_valid_q && (q_pend_q != 0) && q_checked[q_exec_q];

  // ==========================================================================
  // Generator
  // ==========================================================================

  reg gen_active_q;
  reg gen_slot_q;
  reg gen_store_q;
  reg gen_local_q;
  reg [1:0] gen_mask_q;
  reg [GROUPS_W-1:0] gen_g_q;
  reg [GROUPS_W-1:0] gen_gend_q;
  reg [NK_PADDR_W-1:0] gen_ag_q;
  reg [WORD_ADDR_W-1:0] gen_next_w_q;
  reg [4:0] gen_vreg_q;
  reg mask_ready_q;

  wire gen_more = gen_active_q && (gen_g_q < gen_gend_q);
  wire gen_avail = gen_g_q < lx_avail_i[gen_slot_q*GROUPS_W+:GROUPS_W];
  wire [WORD_ADDR_W-1:0] gen_wg = gen_ag_q[NK_PADDR_W-1:NK_BANK_LSB];
  wire [WORD_ADDR_W-1:0] gen_eg = gen_wg + {{(WORD_ADDR_W - 2) {1'b0}}, 2'd3}
                                + {{(WORD_ADDR_W - 1) {1'b0}}, |gen_ag_q[2:0]};
  wire [WORD_ADDR_W-1:0] gen_end_w = (gen_eg < xs_hi_w_q[gen_slot_q]) ? gen_eg : xs_hi_w_q[gen_slot_q];
  wire [WORD_ADDR_W-1:0] gen_start_w = gen_next_w_q;
  wire gen_has_words = gen_end_w >= gen_start_w;
  wire [3:0] gen_span = gen_end_w[3:0] - gen_start_w[3:0] + 4'd1;
  wire [3:0] gen_count = gen_has_words ? gen_span : 4'd0;
  wire [2:0] gen_off = gen_start_w[2:0] - gen_wg[2:0];

  // A masked access reads v0 first, once the older instruction is gone
  // and nk_vseq lets it move, which it does only when no older instruction
  // still has to write v0.
  wire gen_mask_rd = gen_active_q && (gen_mask_q != 2'd0) && !xs_valid_q[!gen_slot_q]
                  && (lx_avail_i[gen_slot_q*GROUPS_W+:GROUPS_W] != {GROUPS_W{1'b0}});

  // ==========================================================================
  // Local request register
  // ==========================================================================

  // The register holds either a load group (with its token) or a store
  // request. Load groups with no new word pass through it without a
  // handshake to keep their order.
  reg lr_full_q;
  reg lr_store_q;
  reg lr_slot_q;
  reg [NK_PADDR_W-1:0] lr_addr_q;
  reg [3:0] lr_count_q;
  reg [NK_BLOCK_BYTES-1:0] lr_mask_q;
  reg [NK_BLOCK_W-1:0] lr_wdata_q;
  reg [GROUPS_W-1:0] lr_g_q;
  reg [2:0] lr_off_q;
  reg [2:0] lr_shift_q;

  assign vlreq_valid_o = lr_full_q && (lr_count_q != 4'd0);
  assign vlreq_we_o    = lr_store_q;
  assign vlreq_addr_o  = lr_addr_q;
  assign vlreq_count_o = lr_count_q;
  assign vlreq_mask_o  = lr_mask_q;
  assign vlreq_wdata_o = lr_wdata_q;

  wire lr_leave = lr_full_q && ((lr_count_q == 4'd0) || vlreq_ready_i);
  wire lr_free = !lr_full_q || lr_leave;

  // load token pipeline matched to the response latency
  reg d1_valid_q;
  reg d1_full_q;
  reg d1_slot_q;
  reg [GROUPS_W-1:0] d1_g_q;
  reg [2:0] d1_off_q;
  reg [2:0] d1_shift_q;
  reg [WIN_W-1:0] d1_win_q;
  reg d2_valid_q;
  reg d2_full_q;
  reg d2_slot_q;
  reg [GROUPS_W-1:0] d2_g_q;
  reg [2:0] d2_off_q;
  reg [2:0] d2_shift_q;
  reg [WIN_W-1:0] d2_win_q;
  reg [NK_WORD_W-1:0] carry_q;

  // write FIFO towards the lanes
  reg [NK_VRF_ADDR_W-1:0] wf_addr_q[0:WF_DEPTH-1];
  reg [NK_GROUP_W-1:0] wf_data_q[0:WF_DEPTH-1];
  reg [GROUP_BYTES-1:0] wf_be_q[0:WF_DEPTH-1];
  reg [WF_W-1:0] wf_rd_q;
  reg [WF_W-1:0] wf_wr_q;
  reg [WF_W:0] wf_count_q;

  wire [2:0] tok_in_flight = {2'd0, lr_full_q && !lr_store_q} + {2'd0, d1_valid_q}
                           + {2'd0, d2_valid_q};
  wire wf_room = ({1'b0, wf_count_q} + {1'b0, tok_in_flight}) < WF_DEPTH;

  // ==========================================================================
  // Remote engine
  // ==========================================================================

  reg rl_start;
  wire gat_ready;
  wire [WIN_W-1:0] gat_data;
  wire rs_ready;
  wire rs_idle;
  reg rs_valid;
  reg [WORD_ADDR_W-1:0] rs_word;
  reg [WIN_W-1:0] rs_data;
  reg [WIN_BYTES-1:0] rs_mask;

  // ==========================================================================
  // Generator step
  // ==========================================================================

  wire load_ok = gen_more && !gen_store_q && mask_ready_q && gen_avail && wf_room;
  wire st_wants_lr;
  wire ld_local_go = load_ok && gen_local_q && lr_free && !st_wants_lr;
  wire ld_remote_go = load_ok && !gen_local_q && gat_ready && !lr_full_q && !d1_valid_q;
  wire st_go_rd;
  wire gen_step = ld_local_go || ld_remote_go || st_go_rd;

  // ==========================================================================
  // VRF reads: v0 for masks, then the groups of a store
  // ==========================================================================

  reg [1:0] tf_kind_q[0:TF_DEPTH-1];
  reg [TF_DEPTH-1:0] tf_slot_q;
  reg [GROUPS_W-1:0] tf_g_q[0:TF_DEPTH-1];
  reg [NK_PADDR_W-1:0] tf_ag_q[0:TF_DEPTH-1];
  reg [TF_W-1:0] tf_rd_q;
  reg [TF_W-1:0] tf_wr_q;
  reg [TF_W:0] tf_count_q;

  wire tf_room = tf_count_q < TF_DEPTH;
  assign st_go_rd = gen_more && gen_store_q && mask_ready_q && gen_avail && tf_room && ls_rd_ready_i
                 && !gen_mask_rd;
  wire mask_go = gen_mask_rd && tf_room && ls_rd_ready_i;

  assign ls_rd_valid_o = (gen_mask_rd && tf_room)
                      || (gen_more && gen_store_q && mask_ready_q && gen_avail && tf_room);
  assign ls_rd_addr_o = gen_mask_rd ? {{(NK_VRF_ADDR_W - 1) {1'b0}}, gen_mask_q[1]}
                                    : {gen_vreg_q, 1'b0} + {1'b0, gen_g_q};

  wire ls_rd_take = ls_rd_valid_o && ls_rd_ready_i;
  wire [1:0] tf_kind = tf_kind_q[tf_rd_q];
  wire tf_slot = tf_slot_q[tf_rd_q];

  // store stage 1 holds the raw group, stage 2 the memory window
  reg s1_valid_q;
  reg s1_slot_q;
  reg [GROUPS_W-1:0] s1_g_q;
  reg [NK_PADDR_W-1:0] s1_ag_q;
  reg [NK_GROUP_W-1:0] s1_data_q;
  reg s2_valid_q;
  reg s2_slot_q;
  reg s2_last_q;
  reg [WORD_ADDR_W-1:0] s2_wg;
  reg [WIN_W-1:0] s2_win_q;
  reg [WIN_BYTES-1:0] s2_msk_q;
  reg [NK_WORD_W-1:0] st_carry_q;
  reg [NK_WORD_BYTES-1:0] st_carry_msk_q;
  reg st_flush_q;
  reg st_flush_slot_q;
  reg [WORD_ADDR_W-1:0] st_flush_w_q;

  wire s2_free;
  wire s1_free = !s1_valid_q || s2_free;
  assign ls_rd_data_ready_o = (tf_kind != TK_GROUP) || s1_free;
  wire ls_rd_data_take = ls_rd_data_valid_i && ls_rd_data_ready_o;

  // ==========================================================================
  // Mask register
  // ==========================================================================

  // v0 arrives in lane order: word w of logical lane L holds mask bits
  // 4j + L for j = 64w to 64w + 63.
  reg [MASK_W-1:0] mask_q;

  always @(posedge clk_i) begin : mask_capture
    integer k;

    if (ls_rd_data_take && (tf_kind != TK_GROUP)) begin
      for (k = 0; k < NK_GROUP_W; k = k + 1) begin
        mask_q[(tf_kind == TK_MASK1 ? NK_GROUP_W : 0) + (k % NK_LANE_W) * NK_LANES + k / NK_LANE_W] <=
            ls_rd_data_i[k];
      end
    end
  end

  // ==========================================================================
  // Store data path
  // ==========================================================================

  wire [ NK_GROUP_W-1:0] st_mem;
  wire [ NK_GROUP_W-1:0] ld_lane;
  wire [GROUP_BYTES-1:0] ld_lane_be;
  reg  [ NK_GROUP_W-1:0] ld_mem;
  reg  [GROUP_BYTES-1:0] ld_be;

  nk_vlsu_pack u_pack (
      .ld_layout_i(reg_layout(xs_layout_q[d2_slot_q], d2_g_q[3:1])),
      .ld_mem_i   (ld_mem),
      .ld_be_i    (ld_be),
      .ld_lane_o  (ld_lane),
      .ld_be_o    (ld_lane_be),
      .st_layout_i(reg_layout(xs_layout_q[s1_slot_q], s1_g_q[3:1])),
      .st_lane_i  (s1_data_q),
      .st_mem_o   (st_mem)
  );

  wire [GROUP_BYTES-1:0] st_en = group_enables(
      s1_g_q[3:0],
      xs_eew_q[s1_slot_q],
      xs_lob_q[s1_slot_q],
      xs_hib_q[s1_slot_q],
      xs_unmasked_q[s1_slot_q],
      mask_q
  );

  // place the 32 group bytes at their offset in a five-word window
  wire [WIN_W-1:0] st_win = {{(WIN_W - NK_GROUP_W) {1'b0}}, st_mem} << {s1_ag_q[2:0], 3'd0};
  wire [WIN_BYTES-1:0] st_wmsk = {{(WIN_BYTES - GROUP_BYTES) {1'b0}}, st_en} << s1_ag_q[2:0];
  wire s1_last = (s1_g_q + 1'b1) == xs_gend_q[s1_slot_q];

  // local store request from stage 2: four words, the first merged with the
  // carry of the previous group
  wire [WORD_ADDR_W-1:0] s2_lo_w = xs_lo_w_q[s2_slot_q];
  wire [WORD_ADDR_W-1:0] s2_hi_w = xs_hi_w_q[s2_slot_q];
  wire [WORD_ADDR_W-1:0] s2_start = (s2_wg < s2_lo_w) ? s2_lo_w : s2_wg;
  wire [WORD_ADDR_W-1:0] s2_top = s2_wg + 37'd3;
  wire [WORD_ADDR_W-1:0] s2_end = (s2_top < s2_hi_w) ? s2_top : s2_hi_w;
  wire s2_any = s2_end >= s2_start;
  wire [3:0] s2_span = s2_end[3:0] - s2_start[3:0] + 4'd1;
  wire [2:0] s2_skip = s2_start[2:0] - s2_wg[2:0];
  wire [WIN_W-1:0] s2_merged = {s2_win_q[WIN_W-1:NK_WORD_W], s2_win_q[NK_WORD_W-1:0] | st_carry_q};
  wire [WIN_BYTES-1:0] s2_mmsk = {
    s2_msk_q[WIN_BYTES-1:NK_WORD_BYTES], s2_msk_q[NK_WORD_BYTES-1:0] | st_carry_msk_q
  };
  wire [WIN_W-1:0] s2_sel = s2_merged >> ({3'd0, s2_skip} * NK_WORD_W);
  wire [WIN_BYTES-1:0] s2_selm = s2_mmsk >> ({3'd0, s2_skip} * NK_WORD_BYTES);
  wire s2_local = xs_local_q[s2_slot_q];

  assign st_wants_lr = (s2_valid_q && s2_local) || st_flush_q;
  wire s2_lr_go = s2_valid_q && s2_local && lr_free && !st_flush_q;
  wire flush_go = st_flush_q && lr_free;
  assign s2_free = !s2_valid_q || s2_lr_go || (!s2_local && rs_ready);

  always @(*) begin
    rs_valid = s2_valid_q && !s2_local;
    rs_word  = s2_wg;
    rs_data  = s2_win_q;
    rs_mask  = s2_msk_q;
  end

  // ==========================================================================
  // Load data path
  // ==========================================================================

  // The window is the group's five words from the first word of its group
  // address. A local response fills it from word d2_off on, below which the
  // carried word of the previous group sits.
  reg [2:0] d2_pos;
  reg [WIN_W-1:0] d2_window;

  always @(*) begin : load_window
    integer k;

    for (k = 0; k < WIN_WORDS; k = k + 1) begin
      d2_pos = k[2:0] - d2_off_q;
      if (d2_full_q) begin
        d2_window[k*NK_WORD_W+:NK_WORD_W] = d2_win_q[k*NK_WORD_W+:NK_WORD_W];
      end else if (k[2:0] < d2_off_q) begin
        d2_window[k*NK_WORD_W+:NK_WORD_W] = carry_q;
      end else begin
        d2_window[k*NK_WORD_W+:NK_WORD_W] = vlrsp_data_i[d2_pos*NK_WORD_W+:NK_WORD_W]
                                          & {NK_WORD_W{vlrsp_valid_i}};
      end
    end
    ld_mem = d2_window[{3'd0, d2_shift_q, 3'd0}+:NK_GROUP_W];
    ld_be = group_enables(
      d2_g_q[3:0],
      xs_eew_q[d2_slot_q],
      xs_lob_q[d2_slot_q],
      xs_hib_q[d2_slot_q],
      xs_unmasked_q[d2_slot_q],
      mask_q
    );
  end

  assign ls_wr_valid_o = wf_count_q != 0;
  assign ls_wr_addr_o  = wf_addr_q[wf_rd_q];
  assign ls_wr_data_o  = wf_data_q[wf_rd_q];
  assign ls_wr_be_o    = wf_be_q[wf_rd_q];
  wire ls_wr_take = ls_wr_valid_o && ls_wr_ready_i;

  // ==========================================================================
  // Completion
  // ==========================================================================

  // Writes complete in order, so a write done belongs to the older load
  // slot until it has every write, then to the younger.
  wire old_is_load = xs_valid_q[xs_old_q] && !xs_store_q[xs_old_q];
  wire old_ld_open = old_is_load
                  && ((xs_g0_q[xs_old_q] + xs_cnt_q[xs_old_q]) < xs_gend_q[xs_old_q]);
  wire wr_done_slot = old_ld_open ? xs_old_q : xs_young;

  reg [1:0] rd_done;
  always @(*) begin
    rd_done = 2'b00;
    if (ls_rd_data_take && (tf_kind == TK_GROUP)) begin
      rd_done[tf_slot] = 1'b1;
    end
  end

  wire [GROUPS_W-1:0] old_prog = xs_g0_q[xs_old_q] + xs_cnt_q[xs_old_q];
  wire old_all = old_prog >= xs_gend_q[xs_old_q];
  wire st_quiet = !s1_valid_q && !s2_valid_q && !st_flush_q && !(lr_full_q && lr_store_q) && rs_idle;
  wire old_gen_done = !(gen_active_q && (gen_slot_q == xs_old_q));
  wire old_done = xs_valid_q[xs_old_q] && old_gen_done && old_all
               && (!xs_store_q[xs_old_q] || (st_quiet && xs_flushed_q[xs_old_q]));

  assign lx_done_o = {old_done && xs_old_q, old_done && !xs_old_q};
  assign lx_prog_o = {xs_g0_q[1] + xs_cnt_q[1], xs_g0_q[0] + xs_cnt_q[0]};

  // ==========================================================================
  // Issue from nk_vseq
  // ==========================================================================

  wire slot_free = !xs_valid_q[0] || !xs_valid_q[1] || old_done;
  wire gen_last = gen_step && ((gen_g_q + 1'b1) == gen_gend_q);
  wire gen_free = !gen_more || gen_last;
  assign lx_ready_o = prep_valid_q && gen_free && slot_free && !core_st_pending_i;
  wire lx_take = lx_valid_i && lx_ready_o;
  wire new_slot = lx_slot_i;
  wire [QP_W-1:0] pi = prep_idx_q;
  wire [BLK_ADDR_W-1:0] prep_blk_lo = prep_lo_w[WORD_ADDR_W-1:NK_BANK_W];
  wire [REL_W-1:0] prep_blk_n = prep_hi_w[NK_BANK_W+:REL_W] - prep_lo_w[NK_BANK_W+:REL_W] + 1'b1;
  wire prep_empty = prep_gend_q == prep_g0_q;

  always @(*) begin
    rl_start = lx_take && !q_store[pi] && !q_local[pi];
  end

  nk_vlsu_remote u_remote (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ld_start_i   (rl_start),
      .ld_blk_lo_i  (prep_blk_lo),
      .ld_blocks_i  (prep_empty ? {REL_W{1'b0}} : prep_blk_n),
      .gat_valid_i  (gen_more && !gen_store_q && !gen_local_q),
      .gat_word_i   (gen_wg),
      .gat_ready_o  (gat_ready),
      .gat_data_o   (gat_data),
      .gat_take_i   (ld_remote_go),
      .st_valid_i   (rs_valid),
      .st_ready_o   (rs_ready),
      .st_word_i    (rs_word),
      .st_data_i    (rs_data),
      .st_mask_i    (rs_mask),
      .st_idle_o    (rs_idle),
      .vrreq_valid_o(vrreq_valid_o),
      .vrreq_ready_i(vrreq_ready_i),
      .vrreq_op_o   (vrreq_op_o),
      .vrreq_size_o (vrreq_size_o),
      .vrreq_addr_o (vrreq_addr_o),
      .vrreq_mask_o (vrreq_mask_o),
      .vrreq_wdata_o(vrreq_wdata_o),
      .vrreq_id_o   (vrreq_id_o),
      .vrrsp_valid_i(vrrsp_valid_i),
      .vrrsp_id_i   (vrrsp_id_i),
      .vrrsp_store_i(vrrsp_store_i),
      .vrrsp_beat_i (vrrsp_beat_i),
      .vrrsp_last_i (vrrsp_last_i),
      .vrrsp_data_i (vrrsp_data_i),
      .vrrsp_err_i  (vrrsp_err_i)
  );

  // ==========================================================================
  // Control state
  // ==========================================================================

  wire q_pop = old_done;

  always @(posedge clk_i or negedge rst_ni) begin : control_state
    integer k;

    if (!rst_ni) begin
      q_head_q       <= {QP_W{1'b0}};
      q_tail_q       <= {QP_W{1'b0}};
      q_count_q      <= {(QP_W + 1) {1'b0}};
      q_exec_q       <= {QP_W{1'b0}};
      q_chk_q        <= {QP_W{1'b0}};
      q_pend_q       <= {(QP_W + 1) {1'b0}};
      q_checked      <= {QD{1'b0}};
      q_store        <= {QD{1'b0}};
      q_fault        <= {QD{1'b0}};
      q_local        <= {QD{1'b0}};
      ld_count_q     <= {(QP_W + 1) {1'b0}};
      st_count_q     <= {(QP_W + 1) {1'b0}};
      ld_new_q       <= 1'b0;
      chk_ff_q       <= 1'b0;
      ld_range_q     <= 1'b0;
      prep_valid_q   <= 1'b0;
      prep_idx_q     <= {QP_W{1'b0}};
      xs_valid_q     <= 2'b00;
      xs_store_q     <= 2'b00;
      xs_local_q     <= 2'b00;
      xs_unmasked_q  <= 2'b11;
      xs_flushed_q   <= 2'b00;
      xs_old_q       <= 1'b0;
      gen_active_q   <= 1'b0;
      gen_slot_q     <= 1'b0;
      gen_store_q    <= 1'b0;
      gen_local_q    <= 1'b0;
      gen_mask_q     <= 2'd0;
      gen_g_q        <= {GROUPS_W{1'b0}};
      gen_gend_q     <= {GROUPS_W{1'b0}};
      gen_vreg_q     <= 5'd0;
      mask_ready_q   <= 1'b0;
      lr_full_q      <= 1'b0;
      lr_store_q     <= 1'b0;
      lr_count_q     <= 4'd0;
      d1_valid_q     <= 1'b0;
      d1_full_q      <= 1'b0;
      d2_valid_q     <= 1'b0;
      d2_full_q      <= 1'b0;
      wf_rd_q        <= {WF_W{1'b0}};
      wf_wr_q        <= {WF_W{1'b0}};
      wf_count_q     <= {(WF_W + 1) {1'b0}};
      tf_rd_q        <= {TF_W{1'b0}};
      tf_wr_q        <= {TF_W{1'b0}};
      tf_count_q     <= {(TF_W + 1) {1'b0}};
      s1_valid_q     <= 1'b0;
      s2_valid_q     <= 1'b0;
      st_carry_q     <= {NK_WORD_W{1'b0}};
      st_carry_msk_q <= {NK_WORD_BYTES{1'b0}};
      st_flush_q     <= 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        xs_cnt_q[k]  <= {GROUPS_W{1'b0}};
        xs_g0_q[k]   <= {GROUPS_W{1'b0}};
        xs_gend_q[k] <= {GROUPS_W{1'b0}};
      end
    end else begin

      // ---------------------------------------------------------------- queue
      if (ck_take) begin
        q_store[q_tail_q]   <= ck_store_i;
        q_checked[q_tail_q] <= 1'b0;
        q_chk_q             <= q_tail_q;
        chk_ff_q            <= ck_mode_i == MODE_FF;
        q_tail_q            <= q_tail_q + 1'b1;
      end
      if (res_valid) begin
        q_checked[q_chk_q] <= 1'b1;
        q_fault[q_chk_q]   <= res_fault;
        q_local[q_chk_q]   <= res_local;
      end
      if (q_pop) begin
        q_head_q <= q_head_q + 1'b1;
      end
      q_count_q <= q_count_q + {{QP_W{1'b0}}, ck_take} - {{QP_W{1'b0}}, q_pop};
      q_pend_q <= q_pend_q + {{QP_W{1'b0}}, ck_take} - {{QP_W{1'b0}}, lx_take};
      ld_count_q <= ld_count_q + {{QP_W{1'b0}}, ck_take && !ck_store_i}
                               - {{QP_W{1'b0}}, q_pop && !xs_store_q[xs_old_q]};
      st_count_q <= st_count_q + {{QP_W{1'b0}}, ck_take && ck_store_i}
                               - {{QP_W{1'b0}}, q_pop && xs_store_q[xs_old_q]};

      // ---------------------------------------------------------------- load range
      ld_new_q <= ck_take && !ck_store_i;
      if (ld_new_q) begin
        if (!ld_range_q || (ld_new_lo_q < ld_lo_q)) begin
          ld_lo_q <= ld_new_lo_q;
        end
        if (!ld_range_q || (ld_new_hi_q > ld_hi_q)) begin
          ld_hi_q <= ld_new_hi_q;
        end
        ld_range_q <= 1'b1;
      end else if (ld_count_q == 0) begin
        ld_range_q <= 1'b0;
      end

      // ---------------------------------------------------------------- preparation
      if (prep_want) begin
        prep_valid_q <= 1'b1;
        prep_idx_q   <= q_exec_q;
      end
      if (lx_take) begin
        prep_valid_q <= 1'b0;
        q_exec_q     <= q_exec_q + 1'b1;
      end

      // ---------------------------------------------------------------- slots
      if (q_pop) begin
        xs_valid_q[xs_old_q] <= 1'b0;
        if (xs_valid_q[xs_young] || (lx_take && (new_slot == xs_young))) begin
          xs_old_q <= xs_young;
        end else if (lx_take) begin
          xs_old_q <= new_slot;
        end
      end
      if (lx_take) begin
        xs_valid_q[new_slot]    <= 1'b1;
        xs_store_q[new_slot]    <= q_store[pi];
        xs_local_q[new_slot]    <= q_local[pi];
        xs_unmasked_q[new_slot] <= lx_vm_i;
        xs_flushed_q[new_slot]  <= !q_store[pi] || prep_empty;
        xs_cnt_q[new_slot]      <= {GROUPS_W{1'b0}};
        xs_g0_q[new_slot]       <= prep_g0_q;
        xs_gend_q[new_slot]     <= prep_gend_q;
        if (!xs_valid_q[xs_old_q]) begin
          xs_old_q <= new_slot;
        end
        gen_active_q <= !prep_empty;
        gen_slot_q   <= new_slot;
        gen_store_q  <= q_store[pi];
        gen_local_q  <= q_local[pi];
        gen_mask_q   <= (lx_vm_i || prep_empty) ? 2'd0 : 2'd1;
        mask_ready_q <= lx_vm_i || prep_empty;
        gen_g_q      <= prep_g0_q;
        gen_gend_q   <= prep_gend_q;
        gen_vreg_q   <= lx_vreg_i;
        gen_next_w_q <= prep_lo_w;
      end else if (gen_active_q && gen_free) begin
        gen_active_q <= 1'b0;
      end
      if (ls_wr_done_i) begin
        xs_cnt_q[wr_done_slot] <= xs_cnt_q[wr_done_slot] + 1'b1;
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (rd_done[k]) begin
          xs_cnt_q[k] <= xs_cnt_q[k] + 1'b1;
        end
      end

      // ---------------------------------------------------------------- mask reads
      if (mask_go) begin
        gen_mask_q <= (gen_mask_q == 2'd1) ? 2'd2 : 2'd0;
      end
      if (ls_rd_data_take && (tf_kind == TK_MASK1)) begin
        mask_ready_q <= 1'b1;
      end

      // ---------------------------------------------------------------- group step
      if (gen_step && !lx_take) begin
        gen_g_q      <= gen_g_q + 1'b1;
        gen_next_w_q <= gen_eg + 1'b1;
      end

      // ---------------------------------------------------------------- local requests
      if (lr_leave) begin
        lr_full_q <= 1'b0;
      end
      if (s2_lr_go) begin
        lr_full_q  <= s2_any;
        lr_store_q <= 1'b1;
        lr_slot_q  <= s2_slot_q;
        lr_count_q <= s2_any ? s2_span : 4'd0;
      end else if (flush_go) begin
        lr_full_q  <= |st_carry_msk_q;
        lr_store_q <= 1'b1;
        lr_slot_q  <= st_flush_slot_q;
        lr_count_q <= 4'd1;
      end else if (ld_local_go) begin
        lr_full_q  <= 1'b1;
        lr_store_q <= 1'b0;
        lr_slot_q  <= gen_slot_q;
        lr_count_q <= gen_count;
      end

      // ---------------------------------------------------------------- response pipeline
      d1_valid_q <= (lr_leave && !lr_store_q) || ld_remote_go;
      d1_full_q  <= ld_remote_go;
      d2_valid_q <= d1_valid_q;
      d2_full_q  <= d1_full_q;

      // ---------------------------------------------------------------- write FIFO
      if (d2_valid_q) begin
        wf_wr_q <= wf_wr_q + 1'b1;
      end
      if (ls_wr_take) begin
        wf_rd_q <= wf_rd_q + 1'b1;
      end
      wf_count_q <= wf_count_q + {{WF_W{1'b0}}, d2_valid_q} - {{WF_W{1'b0}}, ls_wr_take};

      // ---------------------------------------------------------------- read token FIFO
      if (ls_rd_take) begin
        tf_kind_q[tf_wr_q] <= gen_mask_rd ? ((gen_mask_q == 2'd1) ? TK_MASK0 : TK_MASK1) : TK_GROUP;
        tf_slot_q[tf_wr_q] <= gen_slot_q;
        tf_g_q[tf_wr_q] <= gen_g_q;
        tf_ag_q[tf_wr_q] <= gen_ag_q;
        tf_wr_q <= tf_wr_q + 1'b1;
      end
      if (ls_rd_data_take) begin
        tf_rd_q <= tf_rd_q + 1'b1;
      end
      tf_count_q <= tf_count_q + {{TF_W{1'b0}}, ls_rd_take} - {{TF_W{1'b0}}, ls_rd_data_take};

      // ---------------------------------------------------------------- store stages
      if (s1_free) begin
        s1_valid_q <= ls_rd_data_take && (tf_kind == TK_GROUP);
      end
      if (s2_free) begin
        s2_valid_q <= s1_valid_q;
      end
      // The carried word is ORed into the next group, so it starts and is
      // left at zero outside a local store.
      if (s2_lr_go) begin
        st_carry_q     <= s2_merged[WIN_W-1-:NK_WORD_W];
        st_carry_msk_q <= s2_mmsk[WIN_BYTES-1-:NK_WORD_BYTES];
        if (s2_last_q) begin
          st_flush_q <= 1'b1;
        end
      end
      if (flush_go) begin
        st_flush_q                    <= 1'b0;
        st_carry_q                    <= {NK_WORD_W{1'b0}};
        st_carry_msk_q                <= {NK_WORD_BYTES{1'b0}};
        xs_flushed_q[st_flush_slot_q] <= 1'b1;
      end
      if (s2_valid_q && !s2_local && rs_ready && s2_last_q) begin
        xs_flushed_q[s2_slot_q] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Data registers
  // ==========================================================================

  always @(posedge clk_i) begin : data_state
    if (ck_take) begin
      q_eew[q_tail_q]    <= ck_eew_i;
      q_base[q_tail_q]   <= ck_base_i[NK_PADDR_W-1:0];
      q_vstart[q_tail_q] <= ck_vstart_i;
      q_evl[q_tail_q]    <= ck_evl_i;
      ld_new_lo_q        <= ck_lo;
      ld_new_hi_q        <= ck_hi;
    end
    if (res_valid) begin
      q_elem[q_chk_q] <= res_elem;
    end

    if (prep_want) begin
      prep_lob_q  <= pe_lob;
      prep_hib_q  <= pe_hib;
      prep_g0_q   <= pe_g0;
      prep_gend_q <= pe_gend;
      prep_ag_q   <= q_base[q_exec_q] + {{(NK_PADDR_W - GROUPS_W - GROUP_LSB) {1'b0}}, pe_g0, 5'd0};
      prep_lo_w   <= pe_lo_w;
      prep_hi_w   <= pe_hi_w;
    end

    if (lx_take) begin
      xs_layout_q[new_slot] <= lx_layout_i;
      xs_eew_q[new_slot]    <= q_eew[pi];
      xs_vreg_q[new_slot]   <= lx_vreg_i;
      xs_lob_q[new_slot]    <= prep_lob_q;
      xs_hib_q[new_slot]    <= prep_hib_q;
      xs_lo_w_q[new_slot]   <= prep_lo_w;
      xs_hi_w_q[new_slot]   <= prep_hi_w;
      gen_ag_q              <= prep_ag_q;
    end else if (gen_step) begin
      gen_ag_q <= gen_ag_q + 40'd32;
    end

    if (ld_local_go && !(s2_lr_go || flush_go)) begin
      lr_addr_q  <= {gen_start_w, 3'd0};
      lr_mask_q  <= {NK_BLOCK_BYTES{1'b1}};
      lr_g_q     <= gen_g_q;
      lr_off_q   <= gen_off;
      lr_shift_q <= gen_ag_q[2:0];
    end
    if (s2_lr_go) begin
      lr_addr_q  <= {s2_start, 3'd0};
      lr_wdata_q <= {{(NK_BLOCK_W - WIN_W) {1'b0}}, s2_sel};
      lr_mask_q  <= {{(NK_BLOCK_BYTES - WIN_BYTES) {1'b0}}, s2_selm};
    end else if (flush_go) begin
      lr_addr_q  <= {st_flush_w_q, 3'd0};
      lr_wdata_q <= {{(NK_BLOCK_W - NK_WORD_W) {1'b0}}, st_carry_q};
      lr_mask_q  <= {{(NK_BLOCK_BYTES - NK_WORD_BYTES) {1'b0}}, st_carry_msk_q};
    end

    d1_slot_q  <= ld_remote_go ? gen_slot_q : lr_slot_q;
    d1_g_q     <= ld_remote_go ? gen_g_q : lr_g_q;
    d1_off_q   <= ld_remote_go ? 3'd0 : lr_off_q;
    d1_shift_q <= ld_remote_go ? gen_ag_q[2:0] : lr_shift_q;
    d1_win_q   <= gat_data;
    d2_slot_q  <= d1_slot_q;
    d2_g_q     <= d1_g_q;
    d2_off_q   <= d1_off_q;
    d2_shift_q <= d1_shift_q;
    d2_win_q   <= d1_win_q;
    if (d2_valid_q) begin
      carry_q            <= d2_window[WIN_W-1-:NK_WORD_W];
      wf_addr_q[wf_wr_q] <= {xs_vreg_q[d2_slot_q], 1'b0} + {1'b0, d2_g_q};
      wf_data_q[wf_wr_q] <= ld_lane;
      wf_be_q[wf_wr_q]   <= ld_lane_be;
    end

    if (s1_free && ls_rd_data_take && (tf_kind == TK_GROUP)) begin
      s1_slot_q <= tf_slot;
      s1_g_q    <= tf_g_q[tf_rd_q];
      s1_ag_q   <= tf_ag_q[tf_rd_q];
      s1_data_q <= ls_rd_data_i;
    end
    if (s2_free && s1_valid_q) begin
      s2_slot_q <= s1_slot_q;
      s2_last_q <= s1_last;
      s2_wg     <= s1_ag_q[NK_PADDR_W-1:NK_BANK_LSB];
      s2_win_q  <= st_win;
      s2_msk_q  <= st_wmsk;
    end
    if (s2_lr_go) begin
      st_flush_slot_q <= s2_slot_q;
      st_flush_w_q    <= s2_wg + 37'd4;
    end
  end

endmodule
