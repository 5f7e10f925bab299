// ============================================================================
// nk_tile.v : one tile of the mesh
// ============================================================================

module nk_tile (
    clk_i,
    clk_test_i,
    rst_ni,
    tile_id_i,
    cfg_i,
    mtip_i,
    msip_i,
    meip_i,
    barrier_evt_i,
    boot_addr_i,
    fetch_en_i,
    hold_i,
    icache_inv_i,
    held_o,
    tile_in_valid_i,
    tile_in_flit_i,
    tile_in_credit_valid_o,
    tile_in_credit_vc_o,
    tile_out_valid_o,
    tile_out_flit_o,
    tile_out_credit_valid_i,
    tile_out_credit_vc_i,
    err_valid_o,
    err_ready_i,
    err_kind_o,
    err_op_o,
    err_node_o,
    err_part_o,
    err_addr_o,
    tst_valid_i,
    tst_cmd_i,
    tst_tile_i,
    tst_slot_i,
    tst_word_i,
    tst_data_i,
    tst_idle_i,
    tst_done_o,
    tst_result_o,
    map_req_i,
    map_copy_i,
    map_from_i,
    map_to_i,
    map_i,
    map_ack_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"
  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lhm.vh"

  localparam DIRS = 4;
  localparam PMP_ENTRIES = 8;
  localparam PMP_ADDR_W = 38;

  input wire clk_i;
  input wire clk_test_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire mtip_i;
  input wire msip_i;
  input wire meip_i;
  input wire barrier_evt_i;
  input wire [NK_PADDR_W-1:0] boot_addr_i;
  input wire fetch_en_i;
  input wire hold_i;
  input wire icache_inv_i;
  output reg held_o;
  input wire [DIRS-1:0] tile_in_valid_i;
  input wire [DIRS*NK_FLIT_W-1:0] tile_in_flit_i;
  output wire [DIRS-1:0] tile_in_credit_valid_o;
  output wire [DIRS*NK_VCID_W-1:0] tile_in_credit_vc_o;
  output wire [DIRS-1:0] tile_out_valid_o;
  output wire [DIRS*NK_FLIT_W-1:0] tile_out_flit_o;
  input wire [DIRS-1:0] tile_out_credit_valid_i;
  input wire [DIRS*NK_VCID_W-1:0] tile_out_credit_vc_i;
  output wire err_valid_o;
  input wire err_ready_i;
  output wire [NK_ERR_KIND_W-1:0] err_kind_o;
  output wire [NK_OP_W-1:0] err_op_o;
  output wire [NK_NODE_W-1:0] err_node_o;
  output wire [NK_PART_W-1:0] err_part_o;
  output wire [NK_PADDR_W-1:0] err_addr_o;
  input wire tst_valid_i;
  input wire [NK_TST_CMD_W-1:0] tst_cmd_i;
  input wire [NK_TILE_ID_W-1:0] tst_tile_i;
  input wire [NK_LANE_IDX_W-1:0] tst_slot_i;
  input wire [NK_TST_WCODE_W-1:0] tst_word_i;
  input wire [NK_LANE_W-1:0] tst_data_i;
  input wire [NK_LN_IDLE_W-1:0] tst_idle_i;
  output reg tst_done_o;
  output reg [NK_TST_RES_W-1:0] tst_result_o;
  input wire map_req_i;
  input wire map_copy_i;
  input wire [NK_LANE_IDX_W-1:0] map_from_i;
  input wire [NK_LANE_IDX_W-1:0] map_to_i;
  input wire [NK_LN_MAP_W-1:0] map_i;
  output wire map_ack_o;

  // ---------------------------------------------------------------- core data port
  wire                               dreq_valid;
  wire                               dreq_ready;
  wire [                NK_OP_W-1:0] dreq_op;
  wire [              NK_SIZE_W-1:0] dreq_size;
  wire [             NK_PADDR_W-1:0] dreq_addr;
  wire [                       63:0] dreq_wdata;
  wire [           NK_LOAD_ID_W-1:0] dreq_id;
  wire                               dreq_check;
  wire                               dreq_fault;
  wire                               drsp_valid;
  wire                               drsp_store;
  wire [           NK_LOAD_ID_W-1:0] drsp_id;
  wire [                       63:0] drsp_data;
  wire                               drsp_err;
  wire                               dgrant;
  wire [                        1:0] dgrant_id;

  // ---------------------------------------------------------------- refill port
  wire                               ireq_valid;
  wire                               ireq_ready;
  wire [             NK_PADDR_W-1:0] ireq_addr;
  wire                               ireq_fault;
  wire                               irsp_valid;
  wire [                        1:0] irsp_beat;
  wire [                      127:0] irsp_data;
  wire                               irsp_err;

  // ---------------------------------------------------------------- vector dispatch
  wire                               vd_valid;
  wire [                       31:0] vd_insn;
  wire [                       63:0] vd_rs1;
  wire [                       63:0] vd_rs2;
  wire                               vd_ready;
  wire                               vd_illegal;
  wire [                       63:0] vd_vl;
  wire                               vc_valid;
  wire [                       11:0] vc_addr;
  wire [                        1:0] vc_op;
  wire [                       63:0] vc_operand;
  wire                               vc_ready;
  wire [                       63:0] vc_rdata;
  wire                               vr_valid;
  wire                               vr_ready;
  wire [                        4:0] vr_rd;
  wire [                       63:0] vr_data;

  // ---------------------------------------------------------------- vector memory check and order
  wire                               vm_chk_valid;
  wire                               vm_chk_fault;
  wire [                        3:0] vm_chk_cause;
  wire [                       63:0] vm_chk_tval;
  wire [            NK_VSTART_W-1:0] vm_chk_elem;
  wire [          PMP_ENTRIES*8-1:0] pmp_cfg;
  wire [ PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr;
  wire                               priv_u;
  wire                               vm_ld_pending;
  wire                               vm_st_pending;
  wire [             NK_PADDR_W-1:0] vm_ld_lo;
  wire [             NK_PADDR_W-1:0] vm_ld_hi;
  wire [             NK_PADDR_W-1:0] vm_st_lo;
  wire [             NK_PADDR_W-1:0] vm_st_hi;
  wire                               vm_busy;
  wire                               core_st_pending;
  wire                               core_held;

  // ---------------------------------------------------------------- sequencer to nk_vlsu
  wire                               ck_valid;
  wire                               ck_ready;
  wire                               ck_store;
  wire [                        2:0] ck_mode;
  wire [                        1:0] ck_eew;
  wire [                       63:0] ck_base;
  wire [                       63:0] ck_stride;
  wire [                        6:0] ck_index;
  wire [            NK_VSTART_W-1:0] ck_vstart;
  wire [                NK_VL_W-1:0] ck_evl;
  wire                               vm_chk_trim;
  wire                               lx_valid;
  wire                               lx_ready;
  wire                               lx_slot;
  wire [                        4:0] lx_vreg;
  wire                               lx_vm;
  wire [                    8*3-1:0] lx_layout;
  wire [                    2*5-1:0] lx_avail;
  wire [                    2*5-1:0] lx_prog;
  wire [                        1:0] lx_done;

  // ---------------------------------------------------------------- lane array
  wire [            NK_LN_MAP_W-1:0] lane_map;
  wire [          NK_LANE_SLOTS-1:0] lane_idle;
  wire                               vseq_busy;
  wire                               alu_valid;
  wire                               alu_ready;
  wire [            NK_LN_UOP_W-1:0] alu_uop;
  wire                               mac_valid;
  wire                               mac_ready;
  wire [            NK_LN_UOP_W-1:0] mac_uop;
  wire                               xl_valid;
  wire                               xl_ready;
  wire [            NK_XL_UOP_W-1:0] xl_uop;
  wire                               alu_done;
  wire [            NK_LN_TAG_W-1:0] alu_done_tag;
  wire                               alu_done_sat;
  wire                               mac_done;
  wire [            NK_LN_TAG_W-1:0] mac_done_tag;
  wire                               mac_done_sat;
  wire                               xl_done;
  wire [            NK_LN_TAG_W-1:0] xl_done_tag;
  wire [                       63:0] xl_done_data;
  wire                               vxsat;
  wire                               fence_req;
  wire                               fence_ack;
  wire                               copy_valid;
  wire                               copy_ready;
  wire [          NK_LANE_IDX_W-1:0] copy_from;
  wire [          NK_LANE_IDX_W-1:0] copy_to;
  wire                               copy_done;
  wire                               ls_rd_valid;
  wire                               ls_rd_ready;
  wire [          NK_VRF_ADDR_W-1:0] ls_rd_addr;
  wire                               ls_rd_data_valid;
  wire                               ls_rd_data_ready;
  wire [             NK_GROUP_W-1:0] ls_rd_data;
  wire                               ls_wr_valid;
  wire                               ls_wr_ready;
  wire [          NK_VRF_ADDR_W-1:0] ls_wr_addr;
  wire [             NK_GROUP_W-1:0] ls_wr_data;
  wire [                       31:0] ls_wr_be;
  wire                               ls_wr_done;

  // ---------------------------------------------------------------- vector memory ports
  wire                               vlreq_valid;
  wire                               vlreq_ready;
  wire                               vlreq_we;
  wire [             NK_PADDR_W-1:0] vlreq_addr;
  wire [                        3:0] vlreq_count;
  wire [         NK_BLOCK_BYTES-1:0] vlreq_mask;
  wire [             NK_BLOCK_W-1:0] vlreq_wdata;
  wire                               vlreq_fault;
  wire [            NK_VL_TAG_W-1:0] vlreq_tag;
  wire                               vlgrant;
  wire [            NK_VL_TAG_W-1:0] vlgrant_tag;
  wire                               vlrsp_valid;
  wire [             NK_BLOCK_W-1:0] vlrsp_data;
  wire                               vrreq_valid;
  wire                               vrreq_ready;
  wire [                NK_OP_W-1:0] vrreq_op;
  wire [              NK_SIZE_W-1:0] vrreq_size;
  wire [             NK_PADDR_W-1:0] vrreq_addr;
  wire [         NK_BLOCK_BYTES-1:0] vrreq_mask;
  wire [             NK_BLOCK_W-1:0] vrreq_wdata;
  wire [           NK_VLSU_ID_W-1:0] vrreq_id;
  wire                               vrreq_fault;
  wire                               vrrsp_valid;
  wire [           NK_VLSU_ID_W-1:0] vrrsp_id;
  wire                               vrrsp_store;
  wire [                        1:0] vrrsp_beat;
  wire                               vrrsp_last;
  wire [                      127:0] vrrsp_data;
  wire                               vrrsp_err;

  // ---------------------------------------------------------------- tile port to NI
  wire                               tpreq_valid;
  wire                               tpreq_ready;
  wire [               NK_SRC_W-1:0] tpreq_src;
  wire [           NK_VLSU_ID_W-1:0] tpreq_id;
  wire [                NK_OP_W-1:0] tpreq_op;
  wire [              NK_SIZE_W-1:0] tpreq_size;
  wire [             NK_PADDR_W-1:0] tpreq_addr;
  wire [         NK_BLOCK_BYTES-1:0] tpreq_mask;
  wire [             NK_BLOCK_W-1:0] tpreq_wdata;
  wire                               tprsp_valid;
  wire                               tprsp_ready;
  wire [               NK_SRC_W-1:0] tprsp_src;
  wire [           NK_VLSU_ID_W-1:0] tprsp_id;
  wire                               tprsp_store;
  wire [                        1:0] tprsp_beat;
  wire                               tprsp_last;
  wire [                      127:0] tprsp_data;
  wire                               tprsp_err;

  // ---------------------------------------------------------------- home side
  wire [               NK_PARTS-1:0] hreq_valid;
  wire [               NK_PARTS-1:0] hreq_ready;
  wire [       NK_PARTS*NK_OP_W-1:0] hreq_op;
  wire [     NK_PARTS*NK_SIZE_W-1:0] hreq_size;
  wire [    NK_PARTS*NK_PADDR_W-1:0] hreq_addr;
  wire [NK_PARTS*NK_BLOCK_BYTES-1:0] hreq_mask;
  wire [    NK_PARTS*NK_BLOCK_W-1:0] hreq_wdata;
  wire [     NK_PARTS*NK_HART_W-1:0] hreq_hart;
  wire [               NK_PARTS-1:0] hreq_is_hart;
  wire [               NK_PARTS-1:0] hnext_valid;
  wire [       NK_PARTS*NK_OP_W-1:0] hnext_op;
  wire [     NK_PARTS*NK_SIZE_W-1:0] hnext_size;
  wire [    NK_PARTS*NK_PADDR_W-1:0] hnext_addr;
  wire [NK_PARTS*NK_BLOCK_BYTES-1:0] hnext_mask;
  wire [               NK_PARTS-1:0] hrsp_space;
  wire [               NK_PARTS-1:0] hrsp_valid;
  wire [   NK_PARTS*NK_STATUS_W-1:0] hrsp_status;
  wire [    NK_PARTS*NK_BLOCK_W-1:0] hrsp_data;

  // ---------------------------------------------------------------- router local port
  wire                               ni_out_valid;
  wire [              NK_FLIT_W-1:0] ni_out_flit;
  wire                               ni_out_credit_valid;
  wire [              NK_VCID_W-1:0] ni_out_credit_vc;
  wire                               ni_in_valid;
  wire [              NK_FLIT_W-1:0] ni_in_flit;
  wire                               ni_in_credit_valid;
  wire [              NK_VCID_W-1:0] ni_in_credit_vc;
  wire                               ni_idle;
  wire                               tport_idle;

  // ---------------------------------------------------------------- core
  nk_core u_core (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .hart_id_i        (tile_id_i),
      .mtip_i           (mtip_i),
      .msip_i           (msip_i),
      .meip_i           (meip_i),
      .barrier_evt_i    (barrier_evt_i),
      .boot_addr_i      (boot_addr_i),
      .fetch_en_i       (fetch_en_i),
      .hold_i           (hold_i),
      .icache_inv_i     (icache_inv_i),
      .held_o           (core_held),
      .dreq_valid_o     (dreq_valid),
      .dreq_ready_i     (dreq_ready),
      .dreq_op_o        (dreq_op),
      .dreq_size_o      (dreq_size),
      .dreq_addr_o      (dreq_addr),
      .dreq_wdata_o     (dreq_wdata),
      .dreq_id_o        (dreq_id),
      .dreq_check_o     (dreq_check),
      .dreq_fault_i     (dreq_fault),
      .drsp_valid_i     (drsp_valid),
      .drsp_store_i     (drsp_store),
      .drsp_id_i        (drsp_id),
      .drsp_data_i      (drsp_data),
      .drsp_err_i       (drsp_err),
      .dgrant_i         (dgrant),
      .dgrant_id_i      (dgrant_id),
      .ireq_valid_o     (ireq_valid),
      .ireq_ready_i     (ireq_ready),
      .ireq_addr_o      (ireq_addr),
      .ireq_fault_i     (ireq_fault),
      .irsp_valid_i     (irsp_valid),
      .irsp_beat_i      (irsp_beat),
      .irsp_data_i      (irsp_data),
      .irsp_err_i       (irsp_err),
      .vd_valid_o       (vd_valid),
      .vd_insn_o        (vd_insn),
      .vd_rs1_o         (vd_rs1),
      .vd_rs2_o         (vd_rs2),
      .vd_ready_i       (vd_ready),
      .vd_illegal_i     (vd_illegal),
      .vd_vl_i          (vd_vl),
      .vc_valid_o       (vc_valid),
      .vc_addr_o        (vc_addr),
      .vc_op_o          (vc_op),
      .vc_operand_o     (vc_operand),
      .vc_ready_i       (vc_ready),
      .vc_rdata_i       (vc_rdata),
      .vr_valid_i       (vr_valid),
      .vr_ready_o       (vr_ready),
      .vr_rd_i          (vr_rd),
      .vr_data_i        (vr_data),
      .vm_chk_valid_i   (vm_chk_valid),
      .vm_chk_fault_i   (vm_chk_fault),
      .vm_chk_cause_i   (vm_chk_cause),
      .vm_chk_tval_i    (vm_chk_tval),
      .pmp_cfg_o        (pmp_cfg),
      .pmp_addr_o       (pmp_addr),
      .priv_u_o         (priv_u),
      .vm_ld_pending_i  (vm_ld_pending),
      .vm_st_pending_i  (vm_st_pending),
      .vm_ld_lo_i       (vm_ld_lo),
      .vm_ld_hi_i       (vm_ld_hi),
      .vm_st_lo_i       (vm_st_lo),
      .vm_st_hi_i       (vm_st_hi),
      .core_st_pending_o(core_st_pending),
      .trc_valid_o      (),
      .trc_pc_o         (),
      .trc_insn_o       (),
      .trc_trap_o       (),
      .trc_intr_o       (),
      .trc_cause_o      (),
      .trc_tval_o       (),
      .trc_rd_we_o      (),
      .trc_rd_o         (),
      .trc_rd_data_o    (),
      .trc_rd_late_o    (),
      .trc_mem_addr_o   (),
      .trc_late_valid_o (),
      .trc_late_rd_o    (),
      .trc_late_data_o  ()
  );

  // ---------------------------------------------------------------- vector sequencer
  nk_vseq u_vseq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .vd_valid_i    (vd_valid),
      .vd_insn_i     (vd_insn),
      .vd_rs1_i      (vd_rs1),
      .vd_rs2_i      (vd_rs2),
      .vd_ready_o    (vd_ready),
      .vd_illegal_o  (vd_illegal),
      .vd_vl_o       (vd_vl),
      .vc_valid_i    (vc_valid),
      .vc_addr_i     (vc_addr),
      .vc_op_i       (vc_op),
      .vc_operand_i  (vc_operand),
      .vc_ready_o    (vc_ready),
      .vc_rdata_o    (vc_rdata),
      .vr_valid_o    (vr_valid),
      .vr_ready_i    (vr_ready),
      .vr_rd_o       (vr_rd),
      .vr_data_o     (vr_data),
      .fence_req_i   (fence_req),
      .fence_ack_o   (fence_ack),
      .hold_i        (hold_i),
      .lane_map_o    (),
      .ck_valid_o    (ck_valid),
      .ck_ready_i    (ck_ready),
      .ck_store_o    (ck_store),
      .ck_mode_o     (ck_mode),
      .ck_eew_o      (ck_eew),
      .ck_base_o     (ck_base),
      .ck_stride_o   (ck_stride),
      .ck_index_o    (ck_index),
      .ck_vstart_o   (ck_vstart),
      .ck_evl_o      (ck_evl),
      .vm_chk_valid_i(vm_chk_valid),
      .vm_chk_fault_i(vm_chk_fault),
      .vm_chk_elem_i (vm_chk_elem),
      .vm_chk_trim_i (vm_chk_trim),
      .lx_valid_o    (lx_valid),
      .lx_ready_i    (lx_ready),
      .lx_slot_o     (lx_slot),
      .lx_vreg_o     (lx_vreg),
      .lx_vm_o       (lx_vm),
      .lx_layout_o   (lx_layout),
      .lx_avail_o    (lx_avail),
      .lx_prog_i     (lx_prog),
      .lx_done_i     (lx_done),
      .alu_valid_o   (alu_valid),
      .alu_ready_i   (alu_ready),
      .alu_uop_o     (alu_uop),
      .mac_valid_o   (mac_valid),
      .mac_ready_i   (mac_ready),
      .mac_uop_o     (mac_uop),
      .xl_valid_o    (xl_valid),
      .xl_ready_i    (xl_ready),
      .xl_uop_o      (xl_uop),
      .alu_done_i    (alu_done),
      .mac_done_i    (mac_done),
      .xl_done_i     (xl_done),
      .xl_done_data_i(xl_done_data),
      .vxsat_i       (vxsat),
      .lane_idle_i   (lane_idle),
      .busy_o        (vseq_busy)
  );

  // ---------------------------------------------------------------- lane test bus
  // One register stage each way, because the bus and the answers run
  // between nk_lhm at the edge of the mesh and every tile.
  reg                       tst_valid_q;
  reg  [  NK_TST_CMD_W-1:0] tst_cmd_q;
  reg  [ NK_LANE_IDX_W-1:0] tst_slot_q;
  reg  [NK_TST_WCODE_W-1:0] tst_word_q;
  reg  [     NK_LANE_W-1:0] tst_data_q;
  reg  [  NK_LN_IDLE_W-1:0] tst_idle_q;
  wire                      lane_tst_done;
  wire [  NK_TST_RES_W-1:0] lane_tst_result;
  wire                      tst_here = tst_valid_i && (tst_tile_i == tile_id_i);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tst_valid_q  <= 1'b0;
      tst_cmd_q    <= NK_TST_WORD;
      tst_slot_q   <= {NK_LANE_IDX_W{1'b0}};
      tst_word_q   <= NK_TW_CTRL;
      tst_idle_q   <= {NK_LN_IDLE_W{1'b0}};
      tst_done_o   <= 1'b0;
      tst_result_o <= NK_TST_PASS;
    end else begin
      tst_valid_q  <= tst_here;
      tst_idle_q   <= tst_idle_i;
      tst_done_o   <= lane_tst_done;
      tst_result_o <= lane_tst_result;
      if (tst_here) begin
        tst_cmd_q  <= tst_cmd_i;
        tst_slot_q <= tst_slot_i;
        tst_word_q <= tst_word_i;
      end
    end
  end

  // Pattern data is read only with tst_valid_q, so it needs no reset.
  always @(posedge clk_i) begin
    if (tst_here) begin
      tst_data_q <= tst_data_i;
    end
  end

  // ---------------------------------------------------------------- lane map and spare
  nk_xlane_spare u_spare (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .map_req_i   (map_req_i),
      .map_copy_i  (map_copy_i),
      .map_from_i  (map_from_i),
      .map_to_i    (map_to_i),
      .map_i       (map_i),
      .map_ack_o   (map_ack_o),
      .fence_req_o (fence_req),
      .fence_ack_i (fence_ack),
      .copy_valid_o(copy_valid),
      .copy_ready_i(copy_ready),
      .copy_from_o (copy_from),
      .copy_to_o   (copy_to),
      .copy_done_i (copy_done),
      .lane_idle_i (lane_idle),
      .lane_map_o  (lane_map)
  );

  // ---------------------------------------------------------------- lanes
  // A dispatch in progress counts as vector work, so a lane test yields
  // a few cycles before the instruction reaches the lanes.
  nk_lane_array u_lanes (
      .clk_i             (clk_i),
      .clk_test_i        (clk_test_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .vec_busy_i        (vseq_busy || vd_valid),
      .lane_map_i        (lane_map),
      .lane_idle_o       (lane_idle),
      .alu_valid_i       (alu_valid),
      .alu_ready_o       (alu_ready),
      .alu_uop_i         (alu_uop),
      .mac_valid_i       (mac_valid),
      .mac_ready_o       (mac_ready),
      .mac_uop_i         (mac_uop),
      .xl_valid_i        (xl_valid),
      .xl_ready_o        (xl_ready),
      .xl_uop_i          (xl_uop),
      .alu_done_o        (alu_done),
      .alu_done_tag_o    (alu_done_tag),
      .alu_done_sat_o    (alu_done_sat),
      .mac_done_o        (mac_done),
      .mac_done_tag_o    (mac_done_tag),
      .mac_done_sat_o    (mac_done_sat),
      .xl_done_o         (xl_done),
      .xl_done_tag_o     (xl_done_tag),
      .xl_done_data_o    (xl_done_data),
      .vxsat_o           (vxsat),
      .ls_rd_valid_i     (ls_rd_valid),
      .ls_rd_ready_o     (ls_rd_ready),
      .ls_rd_addr_i      (ls_rd_addr),
      .ls_rd_data_valid_o(ls_rd_data_valid),
      .ls_rd_data_ready_i(ls_rd_data_ready),
      .ls_rd_data_o      (ls_rd_data),
      .ls_wr_valid_i     (ls_wr_valid),
      .ls_wr_ready_o     (ls_wr_ready),
      .ls_wr_addr_i      (ls_wr_addr),
      .ls_wr_data_i      (ls_wr_data),
      .ls_wr_be_i        (ls_wr_be),
      .ls_wr_done_o      (ls_wr_done),
      .copy_valid_i      (copy_valid),
      .copy_ready_o      (copy_ready),
      .copy_from_i       (copy_from),
      .copy_to_i         (copy_to),
      .copy_done_o       (copy_done),
      .tst_valid_i       (tst_valid_q),
      .tst_slot_i        (tst_slot_q),
      .tst_cmd_i         (tst_cmd_q),
      .tst_word_i        (tst_word_q),
      .tst_data_i        (tst_data_q),
      .tst_idle_i        (tst_idle_q),
      .tst_done_o        (lane_tst_done),
      .tst_result_o      (lane_tst_result)
  );

  // ---------------------------------------------------------------- vector load/store
  nk_vlsu u_vlsu (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tile_id_i         (tile_id_i),
      .cfg_i             (cfg_i),
      .pmp_cfg_i         (pmp_cfg),
      .pmp_addr_i        (pmp_addr),
      .priv_u_i          (priv_u),
      .core_st_pending_i (core_st_pending),
      .ck_valid_i        (ck_valid),
      .ck_ready_o        (ck_ready),
      .ck_store_i        (ck_store),
      .ck_mode_i         (ck_mode),
      .ck_eew_i          (ck_eew),
      .ck_base_i         (ck_base),
      .ck_stride_i       (ck_stride),
      .ck_index_i        (ck_index),
      .ck_vstart_i       (ck_vstart),
      .ck_evl_i          (ck_evl),
      .vm_chk_valid_o    (vm_chk_valid),
      .vm_chk_fault_o    (vm_chk_fault),
      .vm_chk_cause_o    (vm_chk_cause),
      .vm_chk_tval_o     (vm_chk_tval),
      .vm_chk_elem_o     (vm_chk_elem),
      .vm_chk_trim_o     (vm_chk_trim),
      .vm_ld_pending_o   (vm_ld_pending),
      .vm_st_pending_o   (vm_st_pending),
      .vm_ld_lo_o        (vm_ld_lo),
      .vm_ld_hi_o        (vm_ld_hi),
      .vm_st_lo_o        (vm_st_lo),
      .vm_st_hi_o        (vm_st_hi),
      .vm_busy_o         (vm_busy),
      .lx_valid_i        (lx_valid),
      .lx_ready_o        (lx_ready),
      .lx_slot_i         (lx_slot),
      .lx_vreg_i         (lx_vreg),
      .lx_vm_i           (lx_vm),
      .lx_layout_i       (lx_layout),
      .lx_avail_i        (lx_avail),
      .lx_prog_o         (lx_prog),
      .lx_done_o         (lx_done),
      .vlreq_valid_o     (vlreq_valid),
      .vlreq_ready_i     (vlreq_ready),
      .vlreq_we_o        (vlreq_we),
      .vlreq_addr_o      (vlreq_addr),
      .vlreq_count_o     (vlreq_count),
      .vlreq_mask_o      (vlreq_mask),
      .vlreq_wdata_o     (vlreq_wdata),
      .vlreq_fault_i     (vlreq_fault),
      .vlreq_tag_o       (vlreq_tag),
      .vlgrant_i         (vlgrant),
      .vlgrant_tag_i     (vlgrant_tag),
      .vlrsp_valid_i     (vlrsp_valid),
      .vlrsp_data_i      (vlrsp_data),
      .vrreq_valid_o     (vrreq_valid),
      .vrreq_ready_i     (vrreq_ready),
      .vrreq_op_o        (vrreq_op),
      .vrreq_size_o      (vrreq_size),
      .vrreq_addr_o      (vrreq_addr),
      .vrreq_mask_o      (vrreq_mask),
      .vrreq_wdata_o     (vrreq_wdata),
      .vrreq_id_o        (vrreq_id),
      .vrreq_fault_i     (vrreq_fault),
      .vrrsp_valid_i     (vrrsp_valid),
      .vrrsp_id_i        (vrrsp_id),
      .vrrsp_store_i     (vrrsp_store),
      .vrrsp_beat_i      (vrrsp_beat),
      .vrrsp_last_i      (vrrsp_last),
      .vrrsp_data_i      (vrrsp_data),
      .vrrsp_err_i       (vrrsp_err),
      .ls_rd_valid_o     (ls_rd_valid),
      .ls_rd_ready_i     (ls_rd_ready),
      .ls_rd_addr_o      (ls_rd_addr),
      .ls_rd_data_valid_i(ls_rd_data_valid),
      .ls_rd_data_ready_o(ls_rd_data_ready),
      .ls_rd_data_i      (ls_rd_data),
      .ls_wr_valid_o     (ls_wr_valid),
      .ls_wr_ready_i     (ls_wr_ready),
      .ls_wr_addr_o      (ls_wr_addr),
      .ls_wr_data_o      (ls_wr_data),
      .ls_wr_be_o        (ls_wr_be),
      .ls_wr_done_i      (ls_wr_done)
  );

  // ---------------------------------------------------------------- tile memory
  nk_smem u_smem (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .tile_id_i         (tile_id_i),
      .dreq_valid_i      (dreq_valid),
      .dreq_ready_o      (dreq_ready),
      .dreq_op_i         (dreq_op),
      .dreq_size_i       (dreq_size),
      .dreq_addr_i       (dreq_addr),
      .dreq_wdata_i      (dreq_wdata),
      .dreq_id_i         (dreq_id),
      .dreq_check_i      (dreq_check),
      .dreq_fault_o      (dreq_fault),
      .drsp_valid_o      (drsp_valid),
      .drsp_store_o      (drsp_store),
      .drsp_id_o         (drsp_id),
      .drsp_data_o       (drsp_data),
      .drsp_err_o        (drsp_err),
      .dgrant_o          (dgrant),
      .dgrant_id_o       (dgrant_id),
      .ireq_valid_i      (ireq_valid),
      .ireq_ready_o      (ireq_ready),
      .ireq_addr_i       (ireq_addr),
      .ireq_fault_o      (ireq_fault),
      .irsp_valid_o      (irsp_valid),
      .irsp_beat_o       (irsp_beat),
      .irsp_data_o       (irsp_data),
      .irsp_err_o        (irsp_err),
      .vlreq_valid_i     (vlreq_valid),
      .vlreq_ready_o     (vlreq_ready),
      .vlreq_we_i        (vlreq_we),
      .vlreq_addr_i      (vlreq_addr),
      .vlreq_count_i     (vlreq_count),
      .vlreq_mask_i      (vlreq_mask),
      .vlreq_wdata_i     (vlreq_wdata),
      .vlreq_tag_i       (vlreq_tag),
      .vlreq_fault_o     (vlreq_fault),
      .vlrsp_valid_o     (vlrsp_valid),
      .vlrsp_data_o      (vlrsp_data),
      .vlgrant_o         (vlgrant),
      .vlgrant_tag_o     (vlgrant_tag),
      .vrreq_valid_i     (vrreq_valid),
      .vrreq_ready_o     (vrreq_ready),
      .vrreq_op_i        (vrreq_op),
      .vrreq_size_i      (vrreq_size),
      .vrreq_addr_i      (vrreq_addr),
      .vrreq_mask_i      (vrreq_mask),
      .vrreq_wdata_i     (vrreq_wdata),
      .vrreq_id_i        (vrreq_id),
      .vrreq_fault_o     (vrreq_fault),
      .vrrsp_valid_o     (vrrsp_valid),
      .vrrsp_id_o        (vrrsp_id),
      .vrrsp_store_o     (vrrsp_store),
      .vrrsp_beat_o      (vrrsp_beat),
      .vrrsp_last_o      (vrrsp_last),
      .vrrsp_data_o      (vrrsp_data),
      .vrrsp_err_o       (vrrsp_err),
      .tpreq_valid_o     (tpreq_valid),
      .tpreq_ready_i     (tpreq_ready),
      .tpreq_src_o       (tpreq_src),
      .tpreq_id_o        (tpreq_id),
      .tpreq_op_o        (tpreq_op),
      .tpreq_size_o      (tpreq_size),
      .tpreq_addr_o      (tpreq_addr),
      .tpreq_mask_o      (tpreq_mask),
      .tpreq_wdata_o     (tpreq_wdata),
      .tprsp_valid_i     (tprsp_valid),
      .tprsp_ready_o     (tprsp_ready),
      .tprsp_src_i       (tprsp_src),
      .tprsp_id_i        (tprsp_id),
      .tprsp_store_i     (tprsp_store),
      .tprsp_beat_i      (tprsp_beat),
      .tprsp_last_i      (tprsp_last),
      .tprsp_data_i      (tprsp_data),
      .tprsp_err_i       (tprsp_err),
      .hreq_valid_i      (hreq_valid),
      .hreq_ready_o      (hreq_ready),
      .hreq_op_i         (hreq_op),
      .hreq_size_i       (hreq_size),
      .hreq_addr_i       (hreq_addr),
      .hreq_mask_i       (hreq_mask),
      .hreq_wdata_i      (hreq_wdata),
      .hreq_hart_i       (hreq_hart),
      .hreq_is_hart_i    (hreq_is_hart),
      .hnext_valid_i     (hnext_valid),
      .hnext_op_i        (hnext_op),
      .hnext_size_i      (hnext_size),
      .hnext_addr_i      (hnext_addr),
      .hnext_mask_i      (hnext_mask),
      .hrsp_space_i      (hrsp_space),
      .hrsp_valid_o      (hrsp_valid),
      .hrsp_status_o     (hrsp_status),
      .hrsp_data_o       (hrsp_data),
      .trc_bank_valid_o  (),
      .trc_bank_op_o     (),
      .trc_bank_row_o    (),
      .trc_bank_hart_o   (),
      .trc_bank_is_hart_o(),
      .trc_bank_rdata_o  (),
      .trc_bank_wmask_o  (),
      .trc_bank_wdata_o  (),
      .tport_idle_o      (tport_idle),
      .trc_bank_src_o    ()
  );

  // ---------------------------------------------------------------- network interface
  nk_ni u_ni (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cfg_i                 (cfg_i),
      .tile_id_i             (tile_id_i),
      .tpreq_valid_i         (tpreq_valid),
      .tpreq_ready_o         (tpreq_ready),
      .tpreq_src_i           (tpreq_src),
      .tpreq_id_i            (tpreq_id),
      .tpreq_op_i            (tpreq_op),
      .tpreq_size_i          (tpreq_size),
      .tpreq_addr_i          (tpreq_addr),
      .tpreq_mask_i          (tpreq_mask),
      .tpreq_wdata_i         (tpreq_wdata),
      .tprsp_valid_o         (tprsp_valid),
      .tprsp_ready_i         (tprsp_ready),
      .tprsp_src_o           (tprsp_src),
      .tprsp_id_o            (tprsp_id),
      .tprsp_store_o         (tprsp_store),
      .tprsp_beat_o          (tprsp_beat),
      .tprsp_last_o          (tprsp_last),
      .tprsp_data_o          (tprsp_data),
      .tprsp_err_o           (tprsp_err),
      .lnk_out_valid_o       (ni_out_valid),
      .lnk_out_flit_o        (ni_out_flit),
      .lnk_out_credit_valid_i(ni_out_credit_valid),
      .lnk_out_credit_vc_i   (ni_out_credit_vc),
      .lnk_in_valid_i        (ni_in_valid),
      .lnk_in_flit_i         (ni_in_flit),
      .lnk_in_credit_valid_o (ni_in_credit_valid),
      .lnk_in_credit_vc_o    (ni_in_credit_vc),
      .hreq_valid_o          (hreq_valid),
      .hreq_ready_i          (hreq_ready),
      .hreq_op_o             (hreq_op),
      .hreq_size_o           (hreq_size),
      .hreq_addr_o           (hreq_addr),
      .hreq_mask_o           (hreq_mask),
      .hreq_wdata_o          (hreq_wdata),
      .hreq_hart_o           (hreq_hart),
      .hreq_is_hart_o        (hreq_is_hart),
      .hnext_valid_o         (hnext_valid),
      .hnext_op_o            (hnext_op),
      .hnext_size_o          (hnext_size),
      .hnext_addr_o          (hnext_addr),
      .hnext_mask_o          (hnext_mask),
      .hrsp_space_o          (hrsp_space),
      .hrsp_valid_i          (hrsp_valid),
      .hrsp_status_i         (hrsp_status),
      .hrsp_data_i           (hrsp_data),
      .err_valid_o           (err_valid_o),
      .err_ready_i           (err_ready_i),
      .err_kind_o            (err_kind_o),
      .err_op_o              (err_op_o),
      .err_node_o            (err_node_o),
      .err_part_o            (err_part_o),
      .err_addr_o            (err_addr_o),
      .idle_o                (ni_idle)
  );

  // ---------------------------------------------------------------- router
  // Port 0 is the NI; ports 1 to 4 are the tile's north, east, south and west links.
  nk_rtr u_rtr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .rtr_x_i               ({1'b0, tile_id_i[1:0]} + 3'd1),
      .rtr_y_i               (tile_id_i[3:2]),
      .rtr_in_valid_i        ({tile_in_valid_i, ni_out_valid}),
      .rtr_in_flit_i         ({tile_in_flit_i, ni_out_flit}),
      .rtr_in_credit_valid_o ({tile_in_credit_valid_o, ni_out_credit_valid}),
      .rtr_in_credit_vc_o    ({tile_in_credit_vc_o, ni_out_credit_vc}),
      .rtr_out_valid_o       ({tile_out_valid_o, ni_in_valid}),
      .rtr_out_flit_o        ({tile_out_flit_o, ni_in_flit}),
      .rtr_out_credit_valid_i({tile_out_credit_valid_i, ni_in_credit_valid}),
      .rtr_out_credit_vc_i   ({tile_out_credit_vc_i, ni_in_credit_vc})
  );

  // Done tags and per-port saturation flags duplicate what nk_vseq tracks itself.
  wire unused_done = ^{alu_done_tag, alu_done_sat, mac_done_tag, mac_done_sat, xl_done_tag};

  // ---------------------------------------------------------------- partition hold
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_o <= 1'b0;
    end else begin
      held_o <= hold_i && core_held && !vm_busy && ni_idle && tport_idle;
    end
  end

endmodule
