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
    core_st_pending_i,
    ck_valid_i,
    ck_ready_o,
    ck_store_i,
    ck_mode_i,
    ck_eew_i,
    ck_base_i,
    ck_stride_i,
    ck_index_i,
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
    vm_st_lo_o,
    vm_st_hi_o,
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
    vlreq_tag_o,
    vlreq_fault_i,
    vlgrant_i,
    vlgrant_tag_i,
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
  localparam WF_DEPTH = 6;
  localparam WF_W = 3;
  localparam TF_DEPTH = 4;
  localparam TF_W = 2;
  localparam REL_W = 5;

  // ---------------------------------------------------------------- token kinds
  localparam [1:0] TK_GROUP = 2'd0;
  localparam [1:0] TK_MASK0 = 2'd1;
  localparam [1:0] TK_MASK1 = 2'd2;
  localparam [1:0] TK_INDEX = 2'd3;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire [63:0] pmp_cfg_i;
  input wire [PMP_W-1:0] pmp_addr_i;
  input wire priv_u_i;
  input wire core_st_pending_i;
  input wire ck_valid_i;
  output wire ck_ready_o;
  input wire ck_store_i;
  input wire [2:0] ck_mode_i;
  input wire [1:0] ck_eew_i;
  input wire [63:0] ck_base_i;
  input wire [63:0] ck_stride_i;
  input wire [6:0] ck_index_i;
  input wire [NK_VSTART_W-1:0] ck_vstart_i;
  input wire [NK_VL_W-1:0] ck_evl_i;
  output wire vm_chk_valid_o;
  output wire vm_chk_fault_o;
  output wire [3:0] vm_chk_cause_o;
  output wire [63:0] vm_chk_tval_o;
  output wire [NK_VSTART_W-1:0] vm_chk_elem_o;
  output wire vm_chk_trim_o;
  output wire vm_ld_pending_o;
  output wire vm_st_pending_o;
  output wire [NK_PADDR_W-1:0] vm_ld_lo_o;
  output wire [NK_PADDR_W-1:0] vm_ld_hi_o;
  output wire [NK_PADDR_W-1:0] vm_st_lo_o;
  output wire [NK_PADDR_W-1:0] vm_st_hi_o;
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
  output wire [NK_VL_TAG_W-1:0] vlreq_tag_o;
  input wire vlreq_fault_i;
  input wire vlgrant_i;
  input wire [NK_VL_TAG_W-1:0] vlgrant_tag_i;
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
  // for a masked access, its mask bit is set. A group holds 32 >> eew
  // elements, so its mask bits start at bit g << (5 - eew).
  function automatic [GROUP_BYTES-1:0] group_enables;
    input [3:0] g;
    input [1:0] eew;
    input [BOFF_W-1:0] lob;
    input [BOFF_W-1:0] hib;
    input unmasked;
    input [MASK_W-1:0] mask;
    reg [31:0] bits32;
    reg [15:0] bits16;
    reg [7:0] bits8;
    reg [3:0] bits4;
    reg [GROUP_BYTES-1:0] selected;
    reg above_lo;
    reg below_hi;
    integer b;
    begin
      bits32 = mask[{g, 5'd0}+:32];
      bits16 = mask[{1'b0, g, 4'd0}+:16];
      bits8  = mask[{2'b0, g, 3'd0}+:8];
      bits4  = mask[{3'b0, g, 2'd0}+:4];
      for (b = 0; b < GROUP_BYTES; b = b + 1) begin
        case (eew)
          2'd0:    selected[b] = bits32[b];
          2'd1:    selected[b] = bits16[b/2];
          2'd2:    selected[b] = bits8[b/4];
          default: selected[b] = bits4[b/8];
        endcase
        above_lo = ({1'b0, g} > lob[BOFF_W-1:GROUP_LSB])
                || (({1'b0, g} == lob[BOFF_W-1:GROUP_LSB]) && (b >= lob[GROUP_LSB-1:0]));
        below_hi = ({1'b0, g} < hib[BOFF_W-1:GROUP_LSB])
                || (({1'b0, g} == hib[BOFF_W-1:GROUP_LSB]) && (b < hib[GROUP_LSB-1:0]));
        group_enables[b] = above_lo && below_hi && (unmasked || selected[b]);
      end
    end
  endfunction


  // ==========================================================================
  // Execution slots
  // ==========================================================================

  // Two instructions may execute at once: the older drains its last groups
  // while the younger generates, so back-to-back accesses leave no gap.
  reg [1:0] xs_valid_q;
  reg [1:0] xs_store_q;
  reg [1:0] xs_local_q;
  reg [1:0] xs_unmasked_q;
  reg [1:0] xs_stride_q;
  wire [8*3-1:0] xs_layout_q[0:1];
  wire [1:0] xs_eew_q[0:1];
  wire [4:0] xs_vreg_q[0:1];
  wire [BOFF_W-1:0] xs_lob_q[0:1];
  wire [BOFF_W-1:0] xs_hib_q[0:1];
  reg [GROUPS_W-1:0] xs_g0_q[0:1];
  reg [GROUPS_W-1:0] xs_gend_q[0:1];
  reg [GROUPS_W-1:0] xs_cnt_q[0:1];
  wire [WORD_ADDR_W-1:0] xs_lo_w_q[0:1];
  wire [WORD_ADDR_W-1:0] xs_hi_w_q[0:1];
  reg [1:0] xs_flushed_q;
  reg xs_old_q;

  wire xs_young = !xs_old_q;

  // ==========================================================================
  // Checked instructions
  // ==========================================================================

  wire prep_valid;
  wire prep_store;
  wire prep_local;
  wire prep_stride;
  wire prep_index;
  wire [1:0] prep_index_eew;
  wire [4:0] prep_index_vreg;
  wire [63-NK_PADDR_W:0] prep_base_high;
  wire check_idle;
  wire el_ck_start;
  wire el_ck_store;
  wire [1:0] el_ck_eew;
  wire el_ck_valid;
  wire el_ck_end;
  wire [63:0] el_ck_addr;
  wire [NK_VSTART_W-1:0] el_ck_elem;
  wire [1:0] prep_eew;
  wire [NK_PADDR_W-1:0] prep_base;
  wire [63:0] prep_step;
  wire ext_res_valid;
  wire ext_res_fault;
  wire [3:0] ext_res_cause;
  wire [63:0] ext_res_tval;
  wire [NK_VSTART_W-1:0] ext_res_elem;
  wire el_rep_valid;
  wire el_rep_fault;
  wire [3:0] el_rep_cause;
  wire [63:0] el_rep_tval;
  wire [NK_VSTART_W-1:0] el_rep_elem;
  wire el_range_valid;
  wire [NK_PADDR_W-1:0] el_range_lo;
  wire [NK_PADDR_W-1:0] el_range_hi;
  wire queue_busy;
  wire [BOFF_W-1:0] prep_lob;
  wire [BOFF_W-1:0] prep_hib;
  wire [GROUPS_W-1:0] prep_g0;
  wire [GROUPS_W-1:0] prep_gend;
  wire [NK_PADDR_W-1:0] prep_addr;
  wire [WORD_ADDR_W-1:0] prep_lo_w;
  wire [WORD_ADDR_W-1:0] prep_hi_w;
  wire lx_take;
  wire q_pop;

  nk_vlsu_queue u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tile_id_i        (tile_id_i),
      .cfg_i            (cfg_i),
      .pmp_cfg_i        (pmp_cfg_i),
      .pmp_addr_i       (pmp_addr_i),
      .priv_u_i         (priv_u_i),
      .store_wait_i     (core_st_pending_i),
      .ck_valid_i       (ck_valid_i),
      .ck_ready_o       (ck_ready_o),
      .ck_store_i       (ck_store_i),
      .ck_mode_i        (ck_mode_i),
      .ck_eew_i         (ck_eew_i),
      .ck_base_i        (ck_base_i),
      .ck_stride_i      (ck_stride_i),
      .ck_index_i       (ck_index_i),
      .ck_vstart_i      (ck_vstart_i),
      .ck_evl_i         (ck_evl_i),
      .vm_chk_valid_o   (vm_chk_valid_o),
      .vm_chk_fault_o   (vm_chk_fault_o),
      .vm_chk_cause_o   (vm_chk_cause_o),
      .vm_chk_tval_o    (vm_chk_tval_o),
      .vm_chk_elem_o    (vm_chk_elem_o),
      .vm_chk_trim_o    (vm_chk_trim_o),
      .vm_ld_pending_o  (vm_ld_pending_o),
      .vm_st_pending_o  (vm_st_pending_o),
      .vm_ld_lo_o       (vm_ld_lo_o),
      .vm_ld_hi_o       (vm_ld_hi_o),
      .vm_st_lo_o       (vm_st_lo_o),
      .vm_st_hi_o       (vm_st_hi_o),
      .busy_o           (queue_busy),
      .ext_start_i      (el_ck_start),
      .ext_store_i      (el_ck_store),
      .ext_eew_i        (el_ck_eew),
      .ext_valid_i      (el_ck_valid),
      .ext_end_i        (el_ck_end),
      .ext_addr_i       (el_ck_addr),
      .ext_elem_i       (el_ck_elem),
      .ext_res_valid_o  (ext_res_valid),
      .ext_res_fault_o  (ext_res_fault),
      .ext_res_cause_o  (ext_res_cause),
      .ext_res_tval_o   (ext_res_tval),
      .ext_res_elem_o   (ext_res_elem),
      .rep_valid_i      (el_rep_valid),
      .rep_fault_i      (el_rep_fault),
      .rep_cause_i      (el_rep_cause),
      .rep_tval_i       (el_rep_tval),
      .rep_elem_i       (el_rep_elem),
      .range_valid_i    (el_range_valid),
      .range_lo_i       (el_range_lo),
      .range_hi_i       (el_range_hi),
      .check_idle_o     (check_idle),
      .prep_valid_o     (prep_valid),
      .prep_take_i      (lx_take),
      .prep_store_o     (prep_store),
      .prep_local_o     (prep_local),
      .prep_stride_o    (prep_stride),
      .prep_index_o     (prep_index),
      .prep_index_eew_o (prep_index_eew),
      .prep_index_vreg_o(prep_index_vreg),
      .prep_eew_o       (prep_eew),
      .prep_base_o      (prep_base),
      .prep_base_high_o (prep_base_high),
      .prep_step_o      (prep_step),
      .prep_lob_o       (prep_lob),
      .prep_hib_o       (prep_hib),
      .prep_g0_o        (prep_g0),
      .prep_gend_o      (prep_gend),
      .prep_addr_o      (prep_addr),
      .prep_lo_word_o   (prep_lo_w),
      .prep_hi_word_o   (prep_hi_w),
      .pop_i            (q_pop),
      .pop_store_i      (xs_store_q[xs_old_q])
  );


  // ==========================================================================
  // Generator
  // ==========================================================================

  reg gen_active_q;
  reg gen_stride_q;
  reg gen_index_q;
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
  assign el_ck_store = gen_store_q;
  assign el_ck_eew   = xs_eew_q[gen_slot_q];
  wire gen_avail = gen_g_q < lx_avail_i[gen_slot_q*GROUPS_W+:GROUPS_W];
  wire [WORD_ADDR_W-1:0] gen_wg = gen_ag_q[NK_PADDR_W-1:NK_BANK_LSB];
  wire el_busy;
  wire [MASK_W-1:0] mask_q;
  wire [3:0] el_group;
  wire [1:0] el_index_eew;
  wire el_st_ready;
  wire el_st_done;
  wire el_ld_valid;
  wire el_ld_slot;
  wire [GROUPS_W-1:0] el_ld_group;
  wire [NK_GROUP_W-1:0] el_ld_data;
  wire [GROUP_BYTES-1:0] el_ld_en;
  wire el_ld_done;
  wire el_req_valid;
  wire el_req_ready;
  wire el_req_store;
  wire [NK_SIZE_W-1:0] el_req_size;
  wire [NK_PADDR_W-1:0] el_req_addr;
  wire [NK_BLOCK_BYTES-1:0] el_req_mask;
  wire [NK_WORD_W-1:0] el_req_wdata;
  wire [NK_VLSU_ID_W-1:0] el_req_id;
  wire el_push;
  wire el_checking;
  wire [3:0] en_group = (gen_stride_q && (!gen_store_q || gen_index_q || el_checking)) ? el_group
                                                                                    : gen_g_q[3:0];
  wire [GROUP_BYTES-1:0] gen_en = group_enables(
      en_group[3:0],
      xs_eew_q[gen_slot_q],
      xs_lob_q[gen_slot_q],
      xs_hib_q[gen_slot_q],
      xs_unmasked_q[gen_slot_q],
      mask_q
  );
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
  reg lr_elem_q;
  reg lr_slot_q;
  reg [NK_PADDR_W-1:0] lr_addr_q;
  reg [3:0] lr_count_q;
  reg [NK_BLOCK_BYTES-1:0] lr_mask_q;
  reg [NK_BLOCK_W-1:0] lr_wdata_q;
  reg [GROUPS_W-1:0] lr_g_q;
  reg [GROUP_BYTES-1:0] lr_en_q;
  reg [2:0] lr_off_q;
  reg [2:0] lr_shift_q;

  assign vlreq_valid_o = lr_full_q && (lr_count_q != 4'd0);
  assign vlreq_we_o    = lr_store_q;
  assign vlreq_addr_o  = lr_addr_q;
  assign vlreq_count_o = lr_count_q;
  assign vlreq_mask_o  = lr_mask_q;
  assign vlreq_wdata_o = lr_wdata_q;

  // The tile port performs a taken request when it grants it and returns
  // the tag then, two cycles ahead of the read data. A group with no new
  // word leaves only when no taken read waits for its grant, to keep order.
  assign vlreq_tag_o = {!lr_store_q, lr_slot_q, lr_g_q, lr_en_q, lr_off_q, lr_shift_q};

  reg [1:0] lr_waiting_q;
  wire lr_read_taken = vlreq_valid_o && vlreq_ready_i && !lr_store_q && !vlreq_fault_i;
  wire lr_read_grant = vlgrant_i && vlgrant_tag_i[NK_VL_TAG_W-1];

  // An element read carries group 31, which no group reaches, and its
  // element offset and lane in the enable field.
  localparam [GROUPS_W-1:0] ELEM_GROUP = {GROUPS_W{1'b1}};
  wire lr_elem_grant = lr_read_grant && (vlgrant_tag_i[38+:GROUPS_W] == ELEM_GROUP);
  wire lr_group_grant = lr_read_grant && !lr_elem_grant;
  wire lr_pass = lr_full_q && (lr_count_q == 4'd0) && (lr_waiting_q == 2'd0);
  wire lr_leave = lr_pass || (vlreq_valid_o && vlreq_ready_i);
  wire lr_free = !lr_full_q || lr_leave;
  wire lr_group_read = lr_full_q && !lr_store_q && !lr_elem_q;

  // The register also carries the single-word requests of the element
  // engine, whose answer is the port's handshake and whose read data the
  // engine takes two cycles after the grant.
  wire el_loc_valid;
  wire [NK_PADDR_W-1:0] el_loc_addr;
  wire [4:0] el_loc_offset;
  wire [NK_WORD_BYTES-1:0] el_loc_mask;
  wire [NK_WORD_W-1:0] el_loc_wdata;
  wire el_loc_go;
  wire el_ans_local = vlreq_valid_o && vlreq_ready_i && lr_elem_q;
  wire el_ans_remote;
  wire el_ans_valid = el_ans_local || el_ans_remote;
  wire el_ans_fault = el_ans_local ? vlreq_fault_i : vrreq_fault_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lr_waiting_q <= 2'd0;
    end else begin
      lr_waiting_q <= lr_waiting_q + {1'b0, lr_read_taken} - {1'b0, lr_read_grant};
    end
  end

  // load groups in the response pipeline, the lane write FIFO and the tile port
  wire ld_stage1_valid;
  wire [WF_W:0] ld_pending;
  wire wf_room = ({1'b0, ld_pending} + {{WF_W{1'b0}}, lr_group_read}
                  + {{(WF_W - 1) {1'b0}}, lr_waiting_q}) < WF_DEPTH;

  // ==========================================================================
  // Remote engine
  // ==========================================================================

  reg rl_start;
  wire gat_ready;
  wire [WIN_W-1:0] gat_data;
  wire rs_ready;
  wire rs_idle;
  wire rs_valid;
  wire rs_last;
  wire [WORD_ADDR_W-1:0] rs_word;
  wire [WIN_W-1:0] rs_data;
  wire [WIN_BYTES-1:0] rs_mask;

  // ==========================================================================
  // Generator step
  // ==========================================================================

  // A store still on its way to a port holds back the reads of a younger
  // load, which would otherwise pass it on that port.
  wire store_open = (xs_valid_q & xs_store_q & ~xs_flushed_q) != 2'b00;

  wire load_ok = gen_more && !gen_store_q && !gen_stride_q && mask_ready_q && gen_avail && wf_room;
  wire st_wants_lr;
  wire ld_local_go = load_ok && gen_local_q && lr_free && !st_wants_lr && !store_open;
  wire ld_remote_go = load_ok && !gen_local_q && gat_ready && !lr_full_q && !ld_stage1_valid;
  assign el_loc_go = el_loc_valid && lr_free && !st_wants_lr && !ld_local_go;
  wire st_go_rd;
  wire gen_step = ld_local_go || ld_remote_go || st_go_rd;

  // ==========================================================================
  // VRF reads: v0 for masks, then the groups of a store
  // ==========================================================================

  wire [1:0] tf_kind_q[0:TF_DEPTH-1];
  wire [TF_DEPTH-1:0] tf_slot_q;
  wire [GROUPS_W-1:0] tf_g_q[0:TF_DEPTH-1];
  wire [GROUP_BYTES-1:0] tf_en_q[0:TF_DEPTH-1];
  wire [NK_PADDR_W-1:0] tf_ag_q[0:TF_DEPTH-1];
  reg [TF_W-1:0] tf_rd_q;
  reg [TF_W-1:0] tf_wr_q;
  reg [TF_W:0] tf_count_q;

  wire tf_room = tf_count_q < TF_DEPTH;
  // The element engine reads the index and data groups of an indexed
  // access itself, one at a time, after the mask.
  wire el_rd_valid;
  wire el_rd_index;
  wire [NK_VRF_ADDR_W-1:0] el_rd_addr;
  wire gen_st_rd = gen_more && gen_store_q && !gen_index_q && !el_checking && mask_ready_q && gen_avail
                && tf_room;
  wire el_rd_go = el_rd_valid && !gen_mask_rd && tf_room;
  assign st_go_rd = gen_st_rd && ls_rd_ready_i && !gen_mask_rd;
  wire mask_go = gen_mask_rd && tf_room && ls_rd_ready_i;

  assign ls_rd_valid_o = (gen_mask_rd && tf_room) || gen_st_rd || el_rd_go;
  assign ls_rd_addr_o = gen_mask_rd ? {{(NK_VRF_ADDR_W - 1) {1'b0}}, gen_mask_q[1]}
                      : el_rd_go ? el_rd_addr : {gen_vreg_q, 1'b0} + {1'b0, gen_g_q};

  wire ls_rd_take = ls_rd_valid_o && ls_rd_ready_i;
  wire [1:0] tf_kind_d = gen_mask_rd ? ((gen_mask_q == 2'd1) ? TK_MASK0 : TK_MASK1)
                       : (el_rd_go && el_rd_index) ? TK_INDEX : TK_GROUP;
  wire [GROUPS_W-1:0] tf_g_d = el_rd_go ? {1'b0, el_group} : gen_g_q;

  // token entries, one clock gate each
  genvar token;
  generate
    for (token = 0; token < TF_DEPTH; token = token + 1) begin : g_token
      localparam [TF_W-1:0] TOKEN_ID = token;
      wire clk_token;
      reg [1:0] kind_q;
      reg slot_q;
      reg [GROUPS_W-1:0] group_q;
      reg [GROUP_BYTES-1:0] en_q;
      reg [NK_PADDR_W-1:0] addr_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (ls_rd_take && (tf_wr_q == TOKEN_ID)),
          .clk_o(clk_token)
      );

      always @(posedge clk_token) begin
        kind_q  <= tf_kind_d;
        slot_q  <= gen_slot_q;
        group_q <= tf_g_d;
        en_q    <= gen_en;
        addr_q  <= gen_ag_q;
      end

      assign tf_kind_q[token] = kind_q;
      assign tf_slot_q[token] = slot_q;
      assign tf_g_q[token]    = group_q;
      assign tf_en_q[token]   = en_q;
      assign tf_ag_q[token]   = addr_q;
    end
  endgenerate
  wire [1:0] tf_kind = tf_kind_q[tf_rd_q];
  wire tf_slot = tf_slot_q[tf_rd_q];

  // store groups go to the store stages, mask words to the mask register
  // and index groups to the element engine
  wire st_group_ready;
  assign ls_rd_data_ready_o = (tf_kind != TK_GROUP) || st_group_ready;
  wire ls_rd_data_take = ls_rd_data_valid_i && ls_rd_data_ready_o;
  wire [NK_GROUP_W-1:0] index_group;

  nk_vlsu_unpack u_index_unpack (
      .layout_i({1'b0, el_index_eew}),
      .lane_i  (ls_rd_data_i),
      .mem_o   (index_group)
  );

  // ==========================================================================
  // Mask register
  // ==========================================================================

  // v0 arrives in lane order: word w of logical lane L holds mask bits
  // 4j + L for j = 64w to 64w + 63.

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_mask_half
      wire clk_half;
      reg [NK_GROUP_W-1:0] bits_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (ls_rd_data_take && (tf_kind == (half ? TK_MASK1 : TK_MASK0))),
          .clk_o(clk_half)
      );

      always @(posedge clk_half) begin : capture
        integer k;

        for (k = 0; k < NK_GROUP_W; k = k + 1) begin
          bits_q[(k%NK_LANE_W)*NK_LANES+k/NK_LANE_W] <= ls_rd_data_i[k];
        end
      end

      assign mask_q[half*NK_GROUP_W+:NK_GROUP_W] = bits_q;
    end
  endgenerate

  // ==========================================================================
  // Store and load data paths
  // ==========================================================================

  wire st_lreq_go;
  wire st_lreq_full;
  wire st_lreq_slot;
  wire [NK_PADDR_W-1:0] st_lreq_addr;
  wire [3:0] st_lreq_count;
  wire [NK_BLOCK_BYTES-1:0] st_lreq_mask;
  wire [NK_BLOCK_W-1:0] st_lreq_wdata;
  wire st_elem_valid;
  wire [NK_GROUP_W-1:0] st_elem_data;
  wire [GROUP_BYTES-1:0] st_elem_en;
  wire [1:0] st_flushed;
  wire st_stages_quiet;

  nk_vlsu_store u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .group_valid_i (ls_rd_data_valid_i && (tf_kind == TK_GROUP)),
      .group_ready_o (st_group_ready),
      .group_slot_i  (tf_slot),
      .group_index_i (tf_g_q[tf_rd_q]),
      .group_en_i    (tf_en_q[tf_rd_q]),
      .group_addr_i  (tf_ag_q[tf_rd_q]),
      .group_data_i  (ls_rd_data_i),
      .layouts_i     ({xs_layout_q[1], xs_layout_q[0]}),
      .gends_i       ({xs_gend_q[1], xs_gend_q[0]}),
      .lo_words_i    ({xs_lo_w_q[1], xs_lo_w_q[0]}),
      .hi_words_i    ({xs_hi_w_q[1], xs_hi_w_q[0]}),
      .locals_i      (xs_local_q),
      .strides_i     (xs_stride_q),
      .wants_lreq_o  (st_wants_lr),
      .lreq_free_i   (lr_free),
      .lreq_go_o     (st_lreq_go),
      .lreq_full_o   (st_lreq_full),
      .lreq_slot_o   (st_lreq_slot),
      .lreq_addr_o   (st_lreq_addr),
      .lreq_count_o  (st_lreq_count),
      .lreq_mask_o   (st_lreq_mask),
      .lreq_wdata_o  (st_lreq_wdata),
      .remote_valid_o(rs_valid),
      .remote_last_o (rs_last),
      .remote_ready_i(rs_ready),
      .remote_word_o (rs_word),
      .remote_data_o (rs_data),
      .remote_mask_o (rs_mask),
      .elem_valid_o  (st_elem_valid),
      .elem_ready_i  (el_st_ready),
      .elem_data_o   (st_elem_data),
      .elem_en_o     (st_elem_en),
      .flushed_o     (st_flushed),
      .quiet_o       (st_stages_quiet)
  );

  nk_vlsu_load u_load (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .local_i       (lr_group_grant || (lr_pass && !lr_store_q && !lr_elem_q)),
      .local_slot_i  (lr_group_grant ? vlgrant_tag_i[NK_VL_TAG_W-2] : lr_slot_q),
      .local_group_i (lr_group_grant ? vlgrant_tag_i[38+:GROUPS_W] : lr_g_q),
      .local_en_i    (lr_group_grant ? vlgrant_tag_i[6+:GROUP_BYTES] : lr_en_q),
      .local_offset_i(lr_group_grant ? vlgrant_tag_i[3+:3] : lr_off_q),
      .local_shift_i (lr_group_grant ? vlgrant_tag_i[0+:3] : lr_shift_q),
      .remote_i      (ld_remote_go),
      .remote_slot_i (gen_slot_q),
      .remote_group_i(gen_g_q),
      .remote_en_i   (gen_en),
      .remote_shift_i(gen_ag_q[2:0]),
      .remote_data_i (gat_data),
      .elem_i        (el_push),
      .elem_slot_i   (el_ld_slot),
      .elem_group_i  (el_ld_group),
      .elem_en_i     (el_ld_en),
      .elem_data_i   (el_ld_data),
      .vlrsp_valid_i (vlrsp_valid_i),
      .vlrsp_data_i  (vlrsp_data_i),
      .layouts_i     ({xs_layout_q[1], xs_layout_q[0]}),
      .vregs_i       ({xs_vreg_q[1], xs_vreg_q[0]}),
      .stage1_valid_o(ld_stage1_valid),
      .pending_o     (ld_pending),
      .ls_wr_valid_o (ls_wr_valid_o),
      .ls_wr_ready_i (ls_wr_ready_i),
      .ls_wr_addr_o  (ls_wr_addr_o),
      .ls_wr_data_o  (ls_wr_data_o),
      .ls_wr_be_o    (ls_wr_be_o)
  );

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
  // The element engine's own store is held by old_gen_done. An older store
  // must not wait for the engine, which may be waiting for it to read v0.
  wire st_quiet = st_stages_quiet && !(lr_full_q && lr_store_q) && rs_idle;
  wire old_gen_done = !(gen_active_q && (gen_slot_q == xs_old_q)) && !(el_busy && (gen_slot_q == xs_old_q));
  wire old_done = xs_valid_q[xs_old_q] && old_gen_done && old_all
               && (!xs_store_q[xs_old_q] || (st_quiet && xs_flushed_q[xs_old_q]));

  // A load completes in the cycle that the write of its last group is done,
  // one cycle ahead of its count. The execution slot and the element engine
  // see the completion from the count, which keeps the write done off their
  // paths to nk_vseq.
  wire old_last_write = ls_wr_done_i && old_ld_open && ((old_prog + 1'b1) >= xs_gend_q[xs_old_q]);
  wire old_done_now = old_done || (xs_valid_q[xs_old_q] && old_gen_done && old_last_write);

  assign lx_done_o = {old_done_now && xs_old_q, old_done_now && !xs_old_q};
  assign lx_prog_o = {xs_g0_q[1] + xs_cnt_q[1], xs_g0_q[0] + xs_cnt_q[0]};

  // ==========================================================================
  // Issue from nk_vseq
  // ==========================================================================

  // The element engine starts with nothing older in execution but a local
  // unit-stride load, whose requests are then all ahead of its own on the
  // local port. Any other older access is let complete first, because the
  // engine's requests take the path of their own bytes.
  reg engine_clear;

  always @(*) begin : engine_start
    integer k;

    engine_clear = 1'b1;
    for (k = 0; k < 2; k = k + 1) begin
      if (xs_valid_q[k] && !(old_done && (xs_old_q == k[0]))
          && !(xs_local_q[k] && !xs_store_q[k] && !xs_stride_q[k])) begin
        engine_clear = 1'b0;
      end
    end
  end

  wire slot_free = !xs_valid_q[0] || !xs_valid_q[1] || old_done;
  wire gen_last = gen_step && ((gen_g_q + 1'b1) == gen_gend_q);
  wire gen_free = !gen_more || gen_last;
  assign lx_ready_o = prep_valid && gen_free && slot_free && !core_st_pending_i && !el_busy
                   && (!prep_stride || engine_clear);
  assign lx_take = lx_valid_i && lx_ready_o;
  wire new_slot = lx_slot_i;
  wire [BLK_ADDR_W-1:0] prep_blk_lo = prep_lo_w[WORD_ADDR_W-1:NK_BANK_W];
  wire [REL_W-1:0] prep_blk_n = prep_hi_w[NK_BANK_W+:REL_W] - prep_lo_w[NK_BANK_W+:REL_W] + 1'b1;
  wire prep_empty = prep_gend == prep_g0;

  always @(*) begin
    rl_start = lx_take && !prep_store && !prep_local && !prep_stride;
  end

  wire read_ahead = prep_valid && !prep_store && !prep_local && !prep_stride
                 && ((xs_valid_q & xs_store_q) == 2'b00) && !el_busy;

  nk_vlsu_remote u_remote (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ld_start_i   (rl_start),
      .ld_hold_i    (store_open),
      .ld_blk_lo_i  (prep_blk_lo),
      .ld_blocks_i  (prep_empty ? {REL_W{1'b0}} : prep_blk_n),
      .pf_valid_i   (read_ahead),
      .pf_blk_lo_i  (prep_blk_lo),
      .pf_blocks_i  (prep_empty ? {REL_W{1'b0}} : prep_blk_n),
      .gat_valid_i  (gen_more && !gen_store_q && !gen_local_q),
      .gat_word_i   (gen_wg),
      .gat_ready_o  (gat_ready),
      .gat_data_o   (gat_data),
      .gat_take_i   (ld_remote_go),
      .el_valid_i   (el_req_valid),
      .el_ready_o   (el_req_ready),
      .el_store_i   (el_req_store),
      .el_size_i    (el_req_size),
      .el_addr_i    (el_req_addr),
      .el_mask_i    (el_req_mask),
      .el_wdata_i   (el_req_wdata),
      .el_id_i      (el_req_id),
      .el_answer_o  (el_ans_remote),
      .st_valid_i   (rs_valid),
      .st_last_i    (rs_last),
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
      .vrreq_fault_i(vrreq_fault_i),
      .vrrsp_valid_i(vrrsp_valid_i),
      .vrrsp_id_i   (vrrsp_id_i),
      .vrrsp_store_i(vrrsp_store_i),
      .vrrsp_beat_i (vrrsp_beat_i),
      .vrrsp_last_i (vrrsp_last_i),
      .vrrsp_data_i (vrrsp_data_i),
      .vrrsp_err_i  (vrrsp_err_i)
  );

  // ==========================================================================
  // Strided accesses
  // ==========================================================================

  // The element engine runs one strided or indexed access at a time, and no
  // other access starts while it is busy. Its load groups enter the
  // response pipeline only when no other load group is in flight, so groups
  // are written in order.

  wire el_push_ok = !(lr_full_q && !lr_store_q) && !ld_stage1_valid && wf_room;
  assign el_push = el_ld_valid && el_push_ok;

  nk_vlsu_elem u_elem (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .tile_id_i      (tile_id_i),
      .start_i        (lx_take && prep_stride),
      .store_i        (prep_store),
      .eew_i          (prep_eew),
      .base_i         (prep_base),
      .stride_i       (prep_step),
      .index_i        (prep_index),
      .index_eew_i    (prep_index_eew),
      .index_vreg_i   (prep_index_vreg),
      .base_high_i    (prep_base_high),
      .vreg_i         (lx_vreg_i),
      .slot_i         (new_slot),
      .g0_i           (prep_g0),
      .gend_i         (prep_gend),
      .mask_ready_i   (mask_ready_q),
      .avail_i        (lx_avail_i[gen_slot_q*GROUPS_W+:GROUPS_W]),
      .busy_o         (el_busy),
      .checking_o     (el_checking),
      .rd_valid_o     (el_rd_valid),
      .rd_ready_i     (ls_rd_ready_i && !gen_mask_rd && tf_room),
      .rd_index_o     (el_rd_index),
      .rd_addr_o      (el_rd_addr),
      .idx_valid_i    (ls_rd_data_take && (tf_kind == TK_INDEX)),
      .idx_data_i     (index_group),
      .ck_idle_i      (check_idle),
      .ck_start_o     (el_ck_start),
      .ck_valid_o     (el_ck_valid),
      .ck_end_o       (el_ck_end),
      .ck_addr_o      (el_ck_addr),
      .ck_elem_o      (el_ck_elem),
      .ck_res_valid_i (ext_res_valid),
      .ck_res_fault_i (ext_res_fault),
      .ck_res_cause_i (ext_res_cause),
      .ck_res_tval_i  (ext_res_tval),
      .ck_res_elem_i  (ext_res_elem),
      .index_eew_o    (el_index_eew),
      .group_o        (el_group),
      .group_en_i     (gen_en),
      .st_valid_i     (st_elem_valid),
      .st_data_i      (st_elem_data),
      .st_en_i        (st_elem_en),
      .st_ready_o     (el_st_ready),
      .st_done_o      (el_st_done),
      .ld_valid_o     (el_ld_valid),
      .ld_slot_o      (el_ld_slot),
      .ld_group_o     (el_ld_group),
      .ld_data_o      (el_ld_data),
      .ld_en_o        (el_ld_en),
      .ld_ready_i     (el_push_ok),
      .ld_done_o      (el_ld_done),
      .req_valid_o    (el_req_valid),
      .req_ready_i    (el_req_ready),
      .req_store_o    (el_req_store),
      .req_size_o     (el_req_size),
      .req_addr_o     (el_req_addr),
      .req_mask_o     (el_req_mask),
      .req_wdata_o    (el_req_wdata),
      .req_id_o       (el_req_id),
      .loc_valid_o    (el_loc_valid),
      .loc_ready_i    (el_loc_go),
      .loc_addr_o     (el_loc_addr),
      .loc_offset_o   (el_loc_offset),
      .loc_mask_o     (el_loc_mask),
      .loc_wdata_o    (el_loc_wdata),
      .ans_valid_i    (el_ans_valid),
      .ans_fault_i    (el_ans_fault),
      .lgrant_i       (lr_elem_grant),
      .lgrant_offset_i(vlgrant_tag_i[6+:5]),
      .lgrant_lane_i  (vlgrant_tag_i[11+:3]),
      .lrsp_data_i    (vlrsp_data_i[NK_WORD_W-1:0]),
      .rsp_valid_i    (vrrsp_valid_i && !vrrsp_store_i),
      .rsp_id_i       (vrrsp_id_i),
      .rsp_data_i     (vrrsp_data_i),
      .rep_valid_o    (el_rep_valid),
      .rep_fault_o    (el_rep_fault),
      .rep_cause_o    (el_rep_cause),
      .rep_tval_o     (el_rep_tval),
      .rep_elem_o     (el_rep_elem),
      .range_valid_o  (el_range_valid),
      .range_lo_o     (el_range_lo),
      .range_hi_o     (el_range_hi)
  );

  assign vm_busy_o = queue_busy || el_busy;

  // ==========================================================================
  // Control state
  // ==========================================================================

  assign q_pop = old_done_now;

  always @(posedge clk_i or negedge rst_ni) begin : control_state
    integer k;

    if (!rst_ni) begin
      xs_valid_q    <= 2'b00;
      xs_store_q    <= 2'b00;
      xs_local_q    <= 2'b00;
      xs_stride_q   <= 2'b00;
      xs_unmasked_q <= 2'b11;
      xs_flushed_q  <= 2'b00;
      xs_old_q      <= 1'b0;
      gen_active_q  <= 1'b0;
      gen_slot_q    <= 1'b0;
      gen_store_q   <= 1'b0;
      gen_stride_q  <= 1'b0;
      gen_index_q   <= 1'b0;
      gen_local_q   <= 1'b0;
      gen_mask_q    <= 2'd0;
      gen_g_q       <= {GROUPS_W{1'b0}};
      gen_gend_q    <= {GROUPS_W{1'b0}};
      gen_vreg_q    <= 5'd0;
      mask_ready_q  <= 1'b0;
      lr_full_q     <= 1'b0;
      lr_store_q    <= 1'b0;
      lr_elem_q     <= 1'b0;
      lr_count_q    <= 4'd0;
      tf_rd_q       <= {TF_W{1'b0}};
      tf_wr_q       <= {TF_W{1'b0}};
      tf_count_q    <= {(TF_W + 1) {1'b0}};
      for (k = 0; k < 2; k = k + 1) begin
        xs_cnt_q[k]  <= {GROUPS_W{1'b0}};
        xs_g0_q[k]   <= {GROUPS_W{1'b0}};
        xs_gend_q[k] <= {GROUPS_W{1'b0}};
      end
    end else begin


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
        xs_store_q[new_slot]    <= prep_store;
        xs_local_q[new_slot]    <= prep_local;
        xs_stride_q[new_slot]   <= prep_stride;
        xs_unmasked_q[new_slot] <= lx_vm_i;
        xs_flushed_q[new_slot]  <= !prep_store || prep_empty;
        xs_cnt_q[new_slot]      <= {GROUPS_W{1'b0}};
        xs_g0_q[new_slot]       <= prep_g0;
        xs_gend_q[new_slot]     <= prep_gend;
        if (!xs_valid_q[xs_old_q]) begin
          xs_old_q <= new_slot;
        end
        gen_active_q <= !prep_empty;
        gen_stride_q <= prep_stride;
        gen_index_q  <= prep_index;
        gen_slot_q   <= new_slot;
        gen_store_q  <= prep_store;
        gen_local_q  <= prep_local;
        gen_mask_q   <= (lx_vm_i || prep_empty) ? 2'd0 : 2'd1;
        mask_ready_q <= lx_vm_i || prep_empty;
        gen_g_q      <= prep_g0;
        gen_gend_q   <= prep_gend;
        gen_vreg_q   <= lx_vreg_i;
        gen_next_w_q <= prep_lo_w;
      end else if ((gen_active_q && gen_free) || el_ld_done || el_st_done) begin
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
      if (st_lreq_go) begin
        lr_full_q  <= st_lreq_full;
        lr_store_q <= 1'b1;
        lr_elem_q  <= 1'b0;
        lr_slot_q  <= st_lreq_slot;
        lr_count_q <= st_lreq_count;
      end else if (ld_local_go) begin
        lr_full_q  <= 1'b1;
        lr_store_q <= 1'b0;
        lr_elem_q  <= 1'b0;
        lr_slot_q  <= gen_slot_q;
        lr_count_q <= gen_count;
      end else if (el_loc_go) begin
        lr_full_q  <= 1'b1;
        lr_store_q <= gen_store_q;
        lr_elem_q  <= 1'b1;
        lr_slot_q  <= gen_slot_q;
        lr_count_q <= 4'd1;
      end

      // ---------------------------------------------------------------- read token FIFO
      if (ls_rd_take) begin
        tf_wr_q <= tf_wr_q + 1'b1;
      end
      if (ls_rd_data_take) begin
        tf_rd_q <= tf_rd_q + 1'b1;
      end
      tf_count_q <= tf_count_q + {{TF_W{1'b0}}, ls_rd_take} - {{TF_W{1'b0}}, ls_rd_data_take};

      // ---------------------------------------------------------------- stores written out
      for (k = 0; k < 2; k = k + 1) begin
        if (st_flushed[k]) begin
          xs_flushed_q[k] <= 1'b1;
        end
      end
      if (el_st_done) begin
        xs_flushed_q[gen_slot_q] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Data registers
  // ==========================================================================

  // Slot fields, the group address and the local request load through
  // clock gates of their own.
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      wire clk_slot;
      reg [8*3-1:0] layout_q;
      reg [1:0] eew_q;
      reg [4:0] vreg_q;
      reg [BOFF_W-1:0] lob_q;
      reg [BOFF_W-1:0] hib_q;
      reg [WORD_ADDR_W-1:0] lo_w_q;
      reg [WORD_ADDR_W-1:0] hi_w_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (lx_take && (new_slot == slot)),
          .clk_o(clk_slot)
      );

      always @(posedge clk_slot) begin
        layout_q <= lx_layout_i;
        eew_q    <= prep_eew;
        vreg_q   <= lx_vreg_i;
        lob_q    <= prep_lob;
        hib_q    <= prep_hib;
        lo_w_q   <= prep_lo_w;
        hi_w_q   <= prep_hi_w;
      end

      assign xs_layout_q[slot] = layout_q;
      assign xs_eew_q[slot]    = eew_q;
      assign xs_vreg_q[slot]   = vreg_q;
      assign xs_lob_q[slot]    = lob_q;
      assign xs_hib_q[slot]    = hib_q;
      assign xs_lo_w_q[slot]   = lo_w_q;
      assign xs_hi_w_q[slot]   = hi_w_q;
    end
  endgenerate

  wire clk_ag;
  wire clk_lr;

  nk_clk_gate u_ag_gate (
      .clk_i(clk_i),
      .en_i (lx_take || gen_step),
      .clk_o(clk_ag)
  );

  always @(posedge clk_ag) begin
    gen_ag_q <= lx_take ? prep_addr : gen_ag_q + 40'd32;
  end

  // The three sources of the local request register never load together.
  nk_clk_gate u_lr_gate (
      .clk_i(clk_i),
      .en_i (ld_local_go || st_lreq_go || el_loc_go),
      .clk_o(clk_lr)
  );

  always @(posedge clk_lr) begin
    if (st_lreq_go) begin
      lr_addr_q  <= st_lreq_addr;
      lr_wdata_q <= st_lreq_wdata;
      lr_mask_q  <= st_lreq_mask;
    end else if (el_loc_go) begin
      lr_addr_q  <= {el_loc_addr[NK_PADDR_W-1:NK_BANK_LSB], {NK_BANK_LSB{1'b0}}};
      lr_wdata_q <= {{(NK_BLOCK_W - NK_WORD_W) {1'b0}}, el_loc_wdata};
      lr_mask_q  <= {{(NK_BLOCK_BYTES - NK_WORD_BYTES) {1'b0}}, el_loc_mask};
    end else begin
      lr_addr_q  <= {gen_start_w, 3'd0};
      lr_wdata_q <= {{(NK_BLOCK_W - NK_WORD_W) {1'b0}}, el_loc_wdata};
      lr_mask_q  <= {NK_BLOCK_BYTES{1'b1}};
    end
    if (el_loc_go) begin
      lr_g_q     <= ELEM_GROUP;
      lr_en_q    <= {{(GROUP_BYTES - 8) {1'b0}}, el_loc_addr[2:0], el_loc_offset};
      lr_off_q   <= 3'd0;
      lr_shift_q <= 3'd0;
    end else begin
      lr_g_q     <= gen_g_q;
      lr_en_q    <= gen_en;
      lr_off_q   <= gen_off;
      lr_shift_q <= gen_ag_q[2:0];
    end
  end

endmodule
