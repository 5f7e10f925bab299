// ============================================================================
// nk_vlsu_elem.v : strided and indexed accesses, one request per element
// ============================================================================

module nk_vlsu_elem (
    clk_i,
    rst_ni,
    tile_id_i,
    start_i,
    store_i,
    eew_i,
    base_i,
    stride_i,
    index_i,
    index_eew_i,
    index_vreg_i,
    base_high_i,
    vreg_i,
    slot_i,
    g0_i,
    gend_i,
    mask_ready_i,
    avail_i,
    busy_o,
    checking_o,
    rd_valid_o,
    rd_ready_i,
    rd_index_o,
    rd_addr_o,
    idx_valid_i,
    idx_data_i,
    ck_idle_i,
    ck_start_o,
    ck_valid_o,
    ck_end_o,
    ck_addr_o,
    ck_elem_o,
    ck_res_valid_i,
    ck_res_fault_i,
    ck_res_cause_i,
    ck_res_tval_i,
    ck_res_elem_i,
    index_eew_o,
    group_o,
    group_en_i,
    st_valid_i,
    st_data_i,
    st_en_i,
    st_ready_o,
    st_done_o,
    ld_valid_o,
    ld_slot_o,
    ld_group_o,
    ld_data_o,
    ld_en_o,
    ld_ready_i,
    ld_done_o,
    req_valid_o,
    req_ready_i,
    req_store_o,
    req_size_o,
    req_addr_o,
    req_mask_o,
    req_wdata_o,
    req_id_o,
    loc_valid_o,
    loc_ready_i,
    loc_addr_o,
    loc_offset_o,
    loc_mask_o,
    loc_wdata_o,
    ans_valid_i,
    ans_fault_i,
    lgrant_i,
    lgrant_offset_i,
    lgrant_lane_i,
    lrsp_data_i,
    rsp_valid_i,
    rsp_id_i,
    rsp_data_i,
    rep_valid_o,
    rep_fault_o,
    rep_cause_o,
    rep_tval_o,
    rep_elem_o,
    range_valid_o,
    range_lo_o,
    range_hi_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_vec.vh"

  localparam GROUP_BYTES = NK_GROUP_W / 8;
  localparam GROUPS_W = 5;
  localparam IDS = 4;
  localparam [NK_VLSU_ID_W-1:0] ID_BASE = 4'd4;
  localparam BEAT_W = 128;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire start_i;
  input wire store_i;
  input wire [1:0] eew_i;
  input wire [NK_PADDR_W-1:0] base_i;
  input wire [63:0] stride_i;
  input wire index_i;
  input wire [1:0] index_eew_i;
  input wire [4:0] index_vreg_i;
  input wire [63-NK_PADDR_W:0] base_high_i;
  input wire [4:0] vreg_i;
  input wire slot_i;
  input wire [GROUPS_W-1:0] g0_i;
  input wire [GROUPS_W-1:0] gend_i;
  input wire mask_ready_i;
  input wire [GROUPS_W-1:0] avail_i;
  output wire busy_o;
  output wire checking_o;
  output wire rd_valid_o;
  input wire rd_ready_i;
  output wire rd_index_o;
  output wire [NK_VRF_ADDR_W-1:0] rd_addr_o;
  input wire idx_valid_i;
  input wire [NK_GROUP_W-1:0] idx_data_i;
  input wire ck_idle_i;
  output wire ck_start_o;
  output wire ck_valid_o;
  output wire ck_end_o;
  output wire [63:0] ck_addr_o;
  output wire [NK_VSTART_W-1:0] ck_elem_o;
  input wire ck_res_valid_i;
  input wire ck_res_fault_i;
  input wire [3:0] ck_res_cause_i;
  input wire [63:0] ck_res_tval_i;
  input wire [NK_VSTART_W-1:0] ck_res_elem_i;
  output wire [1:0] index_eew_o;
  output wire [3:0] group_o;
  input wire [GROUP_BYTES-1:0] group_en_i;
  input wire st_valid_i;
  input wire [NK_GROUP_W-1:0] st_data_i;
  input wire [GROUP_BYTES-1:0] st_en_i;
  output wire st_ready_o;
  output wire st_done_o;
  output wire ld_valid_o;
  output wire ld_slot_o;
  output wire [GROUPS_W-1:0] ld_group_o;
  output wire [NK_GROUP_W-1:0] ld_data_o;
  output wire [GROUP_BYTES-1:0] ld_en_o;
  input wire ld_ready_i;
  output wire ld_done_o;
  output wire req_valid_o;
  input wire req_ready_i;
  output wire req_store_o;
  output wire [NK_SIZE_W-1:0] req_size_o;
  output wire [NK_PADDR_W-1:0] req_addr_o;
  output wire [NK_BLOCK_BYTES-1:0] req_mask_o;
  output wire [NK_WORD_W-1:0] req_wdata_o;
  output wire [NK_VLSU_ID_W-1:0] req_id_o;
  output wire loc_valid_o;
  input wire loc_ready_i;
  output wire [NK_PADDR_W-1:0] loc_addr_o;
  output wire [4:0] loc_offset_o;
  output wire [NK_WORD_BYTES-1:0] loc_mask_o;
  output wire [NK_WORD_W-1:0] loc_wdata_o;
  input wire ans_valid_i;
  input wire ans_fault_i;
  input wire lgrant_i;
  input wire [4:0] lgrant_offset_i;
  input wire [2:0] lgrant_lane_i;
  input wire [NK_WORD_W-1:0] lrsp_data_i;
  input wire rsp_valid_i;
  input wire [NK_VLSU_ID_W-1:0] rsp_id_i;
  input wire [BEAT_W-1:0] rsp_data_i;
  output reg rep_valid_o;
  output reg rep_fault_o;
  output reg [3:0] rep_cause_o;
  output reg [63:0] rep_tval_o;
  output reg [NK_VSTART_W-1:0] rep_elem_o;
  output wire range_valid_o;
  output reg [NK_PADDR_W-1:0] range_lo_o;
  output reg [NK_PADDR_W-1:0] range_hi_o;

  // ==========================================================================
  // Element walk
  // ==========================================================================

  // Every access of this engine runs in two walks over its elements, one a
  // cycle. The check walk sends the address of each active element to the
  // element check and ends with a marker. The run walk then sends one
  // request per active element before the first faulting one. A strided
  // walk starts at element 0, whose address is the base, and steps over the
  // elements that are not active.
  localparam [1:0] PH_START = 2'd0;
  localparam [1:0] PH_CHECK = 2'd1;
  localparam [1:0] PH_END = 2'd2;
  localparam [1:0] PH_RUN = 2'd3;

  localparam [3:0] CAUSE_LD_ACCESS = 4'd5;
  localparam [3:0] CAUSE_ST_ACCESS = 4'd7;

  reg active_q;
  reg store_q;
  reg slot_q;
  reg [1:0] eew_q;
  reg [63:0] addr_q;
  reg [63:0] stride_q;
  reg [NK_VL_W-1:0] elem_q;
  reg [GROUPS_W-1:0] group_q;
  reg [GROUPS_W-1:0] g0_q;
  reg [GROUPS_W-1:0] gend_q;
  reg held_q;
  wire [NK_GROUP_W-1:0] data_q;
  reg [GROUP_BYTES-1:0] en_q;
  reg [GROUP_BYTES-1:0] got_q;  // bytes that arrived or are not wanted

  // indexed accesses
  reg [1:0] phase_q;
  reg index_q;
  reg [1:0] ieew_q;
  reg [4:0] ivreg_q;
  reg [4:0] vreg_q;
  reg [63:0] base_q;
  reg [NK_VL_W-1:0] limit_q;
  reg idx_have_q;
  reg idx_pend_q;
  reg [3:0] idx_group_q;
  reg [NK_GROUP_W-1:0] idx_buf_q;
  reg data_asked_q;

  // first fault of the access
  reg fault_q;
  reg [3:0] fault_cause_q;
  reg [63:0] fault_tval_q;
  reg [NK_VSTART_W-1:0] fault_elem_q;

  // the one element request waiting for its port answer
  reg flight_q;
  reg flight_local_q;
  reg [NK_VSTART_W-1:0] flight_elem_q;
  reg [NK_PADDR_W-1:0] flight_addr_q;
  reg [1:0] flight_id_q;

  // local element reads, two cycles from answer to data
  reg local1_q;
  reg local2_q;
  reg [4:0] local1_offset_q;
  reg [4:0] local2_offset_q;
  reg [2:0] local1_lane_q;
  reg [2:0] local2_lane_q;

  // load responses outstanding, by identifier
  reg [IDS-1:0] id_busy_q;
  reg [4:0] id_offset_q[0:IDS-1];
  reg [3:0] id_lane_q[0:IDS-1];

  // bytes of the elements loaded
  reg range_any_q;

  wire [4:0] elems_log = 5'd5 - {3'd0, eew_q};
  wire [NK_VL_W-1:0] group_first = {{(NK_VL_W - GROUPS_W) {1'b0}}, group_q} << elems_log;
  wire [NK_VL_W-1:0] group_next = {{(NK_VL_W - GROUPS_W) {1'b0}}, group_q + 1'b1} << elems_log;
  wire walking = elem_q < group_first;
  wire in_reach = !walking && (elem_q < group_next);
  wire [4:0] offset = elem_q[4:0] << eew_q;
  wire wanted = en_q[offset];
  wire last_group = (group_q + 1'b1) == gend_q;
  wire running = active_q && (phase_q == PH_RUN);
  wire [NK_VL_W-1:0] run_first = {{(NK_VL_W - GROUPS_W) {1'b0}}, g0_q} << elems_log;
  wire [NK_VL_W-1:0] walk_first = index_q ? run_first : {NK_VL_W{1'b0}};

  // ---------------------------------------------------------------- index of the element
  // Index bytes of element e start at e << index EEW; the index register
  // holds at most 512 of them.
  wire [8:0] idx_byte = elem_q[8:0] << ieew_q;
  wire [3:0] idx_group = idx_byte[8:5];
  wire idx_ok = !index_q || (idx_have_q && (idx_group_q == idx_group));
  // An index is aligned to its own size within the group.
  reg [63:0] idx_value;

  always @(*) begin
    case (ieew_q)
      2'd0:    idx_value = {56'd0, idx_buf_q[{idx_byte[4:0], 3'd0}+:8]};
      2'd1:    idx_value = {48'd0, idx_buf_q[{idx_byte[4:1], 4'd0}+:16]};
      2'd2:    idx_value = {32'd0, idx_buf_q[{idx_byte[4:2], 5'd0}+:32]};
      default: idx_value = idx_buf_q[{idx_byte[4:3], 6'd0}+:64];
    endcase
  end

  // Element addresses are formed modulo 2^64.
  wire [63:0] idx_sum = base_q + idx_value;
  wire [63:0] check_addr = index_q ? idx_sum : addr_q;
  wire [NK_PADDR_W-1:0] elem_addr = index_q ? idx_sum[NK_PADDR_W-1:0] : addr_q[NK_PADDR_W-1:0];
  wire elem_local = (elem_addr[NK_PADDR_W-1:NK_SMEM_SIZE_LOG] == NK_SMEM_BASE[NK_PADDR_W-1:NK_SMEM_SIZE_LOG])
                 && (elem_addr[NK_TILE_MEM_LOG+:NK_TILE_ID_W] == tile_id_i);

  // ---------------------------------------------------------------- check walk
  wire [NK_VL_W-1:0] check_group = elem_q >> elems_log;
  wire check_walk = active_q && (phase_q == PH_CHECK);
  wire check_past = check_group >= {{(NK_VL_W - GROUPS_W) {1'b0}}, gend_q};
  wire check_enabled = group_en_i[offset];
  wire check_done = ck_res_valid_i && ((phase_q == PH_CHECK) || (phase_q == PH_END));
  assign ck_start_o = active_q && (phase_q == PH_START) && mask_ready_i && ck_idle_i
                   && ((avail_i != {GROUPS_W{1'b0}}) || (g0_q == gend_q));
  assign ck_valid_o = check_walk && !ck_res_valid_i && (check_past || (check_enabled && idx_ok));
  assign ck_end_o = check_past;
  assign ck_addr_o = check_addr;
  assign ck_elem_o = elem_q[NK_VSTART_W-1:0];
  wire check_step = check_walk && !ck_res_valid_i && !check_past && (!check_enabled || idx_ok);

  // ---------------------------------------------------------------- elements kept
  // Elements from the first faulting one on are left out of the run.
  // Element e of the group is kept while e is below limit - first, so one
  // difference and a thermometer over the 32 element positions serve all
  // bytes.
  function automatic [GROUP_BYTES-1:0] kept;
    input [NK_VL_W-1:0] first;
    input [1:0] eew;
    input [NK_VL_W-1:0] limit;
    reg [NK_VL_W:0] room;
    reg [GROUP_BYTES-1:0] below;
    integer b;
    begin
      room = {1'b0, limit} - {1'b0, first};
      for (b = 0; b < GROUP_BYTES; b = b + 1) begin
        below[b] = !room[NK_VL_W] && (room[NK_VL_W-1:0] > b[NK_VL_W-1:0]);
      end
      for (b = 0; b < GROUP_BYTES; b = b + 1) begin
        case (eew)
          2'd0:    kept[b] = below[b];
          2'd1:    kept[b] = below[b/2];
          2'd2:    kept[b] = below[b/4];
          default: kept[b] = below[b/8];
        endcase
      end
    end
  endfunction

  wire [GROUP_BYTES-1:0] keep = kept(group_first, eew_q, limit_q);
  wire [GROUP_BYTES-1:0] keep_flight = kept(group_first, eew_q, {1'b0, flight_elem_q});

  reg [1:0] free_id;
  reg any_free;

  always @(*) begin : pick_id
    integer k;

    free_id  = 2'd0;
    any_free = 1'b0;
    for (k = IDS - 1; k >= 0; k = k - 1) begin
      if (!id_busy_q[k]) begin
        free_id  = k[1:0];
        any_free = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- run walk
  // A request is sent only once the one before it has its port answer, so a
  // blocked element is known before any later element is sent. An element
  // in the tile's own memory takes the local port and every other element
  // the remote port, the path of every other access to the same bytes.
  wire answer_fault = ans_valid_i && ans_fault_i;
  wire free_to_send = !flight_q || (ans_valid_i && !ans_fault_i);
  wire sending = running && held_q && in_reach && wanted && idx_ok && free_to_send;
  wire take_local = elem_local;
  wire send_remote = sending && !take_local && (store_q || any_free);
  wire send_local = sending && take_local;
  wire sent = (send_remote && req_ready_i) || (send_local && loc_ready_i);
  wire stepping = running && mask_ready_i && (walking || (held_q && in_reach && (!wanted || sent)));
  wire group_end = running && held_q && !walking && !in_reach && !flight_q;
  wire ld_complete = !store_q && group_end && (id_busy_q == {IDS{1'b0}}) && !local1_q && !local2_q
                  && (&got_q);
  wire load_open = running && !held_q && !walking && !store_q && mask_ready_i && (group_q < avail_i);
  wire finish_group = store_q ? group_end : (ld_complete && ld_ready_i);
  wire finish = (finish_group && last_group) || (check_done && (g0_q == gend_q));

  assign busy_o        = active_q;
  assign checking_o    = active_q && (phase_q != PH_RUN);
  assign index_eew_o   = ieew_q;
  assign group_o       = (phase_q == PH_RUN) ? group_q[3:0] : check_group[3:0];
  assign st_ready_o    = running && store_q && !held_q && !walking;
  assign st_done_o     = store_q && finish_group && last_group;
  assign ld_valid_o    = ld_complete;
  assign ld_slot_o     = slot_q;
  assign ld_group_o    = group_q;
  assign ld_data_o     = data_q;
  assign ld_en_o       = en_q;
  assign ld_done_o     = !store_q && finish_group && last_group;

  // The bytes of the loaded elements join the scalar load ordering range in
  // the cycle before the report.
  assign range_valid_o = finish && !store_q && range_any_q;

  // ---------------------------------------------------------------- register reads
  // An indexed access reads its index groups, and the data groups of a
  // store, one at a time.
  wire need_index = index_q && !idx_ok && !idx_pend_q
                 && ((check_walk && !check_past && check_enabled) || (running && held_q && in_reach && wanted));
  wire need_data = index_q && store_q && running && !held_q && !walking && !data_asked_q;

  assign rd_valid_o = need_index || need_data;
  assign rd_index_o = need_index;
  assign rd_addr_o  = need_index ? {ivreg_q, 1'b0} + {2'd0, idx_group}
                                 : {vreg_q, 1'b0} + {1'b0, group_q};
  wire rd_take = rd_valid_o && rd_ready_i;

  // ==========================================================================
  // Requests
  // ==========================================================================

  // An element of 8 bytes or fewer travels in the word of its address, so
  // the element is repeated over every lane that its size allows.
  reg [63:0] element;
  reg [7:0] size_mask;

  always @(*) begin
    case (eew_q)
      2'd0: begin
        element   = {8{data_q[{offset, 3'd0}+:8]}};
        size_mask = 8'h01;
      end
      2'd1: begin
        element   = {4{data_q[{offset[4:1], 4'd0}+:16]}};
        size_mask = 8'h03;
      end
      2'd2: begin
        element   = {2{data_q[{offset[4:2], 5'd0}+:32]}};
        size_mask = 8'h0f;
      end
      default: begin
        element   = data_q[{offset[4:3], 6'd0}+:64];
        size_mask = 8'hff;
      end
    endcase
  end

  assign req_valid_o = send_remote;
  assign req_store_o = store_q;
  assign req_size_o  = {1'b0, eew_q};
  assign req_addr_o  = elem_addr;
  assign req_mask_o  = {{(NK_BLOCK_BYTES - 8) {1'b0}}, size_mask} << elem_addr[5:0];
  assign req_wdata_o = element;
  assign req_id_o    = ID_BASE | {{(NK_VLSU_ID_W - 2) {1'b0}}, free_id};

  assign loc_valid_o = send_local;
  assign loc_addr_o  = elem_addr;
  assign loc_offset_o = offset;
  assign loc_mask_o  = size_mask << elem_addr[2:0];
  assign loc_wdata_o = element;

  // ==========================================================================
  // Load responses
  // ==========================================================================

  // The element sits in the beat or word at the lanes of its address; it is
  // placed repeated over the group and written at its own bytes. A remote
  // and a local element can arrive in the same cycle.
  wire rsp_take = rsp_valid_i && active_q && (rsp_id_i[NK_VLSU_ID_W-1:2] == ID_BASE[NK_VLSU_ID_W-1:2]);
  wire [1:0] rsp_slot = rsp_id_i[1:0];
  wire [BEAT_W-1:0] rsp_shifted = rsp_data_i >> {id_lane_q[rsp_slot], 3'd0};
  wire [NK_WORD_W-1:0] local_shifted = lrsp_data_i >> {local2_lane_q, 3'd0};
  reg [NK_GROUP_W-1:0] rsp_group;
  reg [NK_GROUP_W-1:0] local_group;
  reg [GROUP_BYTES-1:0] rsp_bytes;
  reg [GROUP_BYTES-1:0] local_bytes;

  always @(*) begin
    case (eew_q)
      2'd0: begin
        rsp_group   = {32{rsp_shifted[7:0]}};
        local_group = {32{local_shifted[7:0]}};
      end
      2'd1: begin
        rsp_group   = {16{rsp_shifted[15:0]}};
        local_group = {16{local_shifted[15:0]}};
      end
      2'd2: begin
        rsp_group   = {8{rsp_shifted[31:0]}};
        local_group = {8{local_shifted[31:0]}};
      end
      default: begin
        rsp_group   = {4{rsp_shifted[63:0]}};
        local_group = {4{local_shifted[63:0]}};
      end
    endcase
    rsp_bytes   = rsp_take ? ({{(GROUP_BYTES - 8) {1'b0}}, size_mask} << id_offset_q[rsp_slot])
                           : {GROUP_BYTES{1'b0}};
    local_bytes = local2_q ? ({{(GROUP_BYTES - 8) {1'b0}}, size_mask} << local2_offset_q)
                           : {GROUP_BYTES{1'b0}};
  end

  // ==========================================================================
  // State
  // ==========================================================================

  wire [NK_PADDR_W-1:0] flight_last = flight_addr_q + {{(NK_PADDR_W - 4) {1'b0}}, 4'd1 << eew_q} - 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin : walk_state
    integer k;

    if (!rst_ni) begin
      active_q        <= 1'b0;
      store_q         <= 1'b0;
      slot_q          <= 1'b0;
      eew_q           <= 2'd0;
      addr_q          <= 64'd0;
      stride_q        <= 64'd0;
      elem_q          <= {NK_VL_W{1'b0}};
      group_q         <= {GROUPS_W{1'b0}};
      g0_q            <= {GROUPS_W{1'b0}};
      gend_q          <= {GROUPS_W{1'b0}};
      held_q          <= 1'b0;
      en_q            <= {GROUP_BYTES{1'b0}};
      got_q           <= {GROUP_BYTES{1'b0}};
      phase_q         <= PH_RUN;
      index_q         <= 1'b0;
      ieew_q          <= 2'd0;
      ivreg_q         <= 5'd0;
      vreg_q          <= 5'd0;
      base_q          <= 64'd0;
      limit_q         <= {NK_VL_W{1'b1}};
      idx_have_q      <= 1'b0;
      idx_pend_q      <= 1'b0;
      idx_group_q     <= 4'd0;
      data_asked_q    <= 1'b0;
      fault_q         <= 1'b0;
      fault_cause_q   <= 4'd0;
      fault_tval_q    <= 64'd0;
      fault_elem_q    <= {NK_VSTART_W{1'b0}};
      flight_q        <= 1'b0;
      flight_local_q  <= 1'b0;
      flight_elem_q   <= {NK_VSTART_W{1'b0}};
      flight_addr_q   <= {NK_PADDR_W{1'b0}};
      flight_id_q     <= 2'd0;
      local1_q        <= 1'b0;
      local2_q        <= 1'b0;
      local1_offset_q <= 5'd0;
      local2_offset_q <= 5'd0;
      local1_lane_q   <= 3'd0;
      local2_lane_q   <= 3'd0;
      range_any_q     <= 1'b0;
      range_lo_o      <= {NK_PADDR_W{1'b0}};
      range_hi_o      <= {NK_PADDR_W{1'b0}};
      rep_valid_o     <= 1'b0;
      id_busy_q       <= {IDS{1'b0}};
      for (k = 0; k < IDS; k = k + 1) begin
        id_offset_q[k] <= 5'd0;
        id_lane_q[k]   <= 4'd0;
      end
    end else begin
      rep_valid_o <= finish;

      if (start_i) begin
        active_q     <= 1'b1;
        store_q      <= store_i;
        slot_q       <= slot_i;
        eew_q        <= eew_i;
        addr_q       <= {base_high_i, base_i};
        stride_q     <= stride_i;
        elem_q       <= {NK_VL_W{1'b0}};
        group_q      <= g0_i;
        g0_q         <= g0_i;
        gend_q       <= gend_i;
        held_q       <= 1'b0;
        phase_q      <= PH_START;
        index_q      <= index_i;
        ieew_q       <= index_eew_i;
        ivreg_q      <= index_vreg_i;
        vreg_q       <= vreg_i;
        base_q       <= {base_high_i, base_i};
        limit_q      <= {NK_VL_W{1'b1}};
        idx_have_q   <= 1'b0;
        data_asked_q <= 1'b0;
        fault_q      <= 1'b0;
        range_any_q  <= 1'b0;
      end else begin

        // ---------------------------------------------------------------- check walk
        if (ck_start_o) begin
          phase_q <= PH_CHECK;
          elem_q  <= walk_first;
          addr_q  <= base_q;
        end
        if (ck_valid_o && ck_end_o) begin
          phase_q <= PH_END;
        end
        if (check_done) begin
          phase_q <= PH_RUN;
          elem_q <= walk_first;
          addr_q <= base_q;
          limit_q <= ck_res_fault_i ? {1'b0, ck_res_elem_i} : {NK_VL_W{1'b1}};
          fault_q <= ck_res_fault_i;
          fault_cause_q <= ck_res_cause_i;
          fault_tval_q <= ck_res_tval_i;
          fault_elem_q <= ck_res_elem_i;
          if (g0_q == gend_q) begin
            active_q <= 1'b0;
          end
        end

        // ---------------------------------------------------------------- both walks
        if (check_step || stepping) begin
          elem_q <= elem_q + 1'b1;
          addr_q <= addr_q + stride_q;
        end

        // a load group opens once the walk reaches it and the sequencer
        // frees its registers, a store group when its data arrives
        if (load_open) begin
          held_q <= 1'b1;
          en_q   <= group_en_i & keep;
        end
        if (st_valid_i && st_ready_o) begin
          held_q       <= 1'b1;
          en_q         <= st_en_i & keep;
          data_asked_q <= 1'b0;
        end

        // A blocked element ends the run there: it and every later element
        // of the held group are dropped, and the limit keeps later groups
        // empty.
        if (answer_fault) begin
          limit_q       <= {1'b0, flight_elem_q};
          fault_q       <= 1'b1;
          fault_cause_q <= store_q ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
          fault_tval_q  <= {{(64 - NK_PADDR_W) {1'b0}}, flight_addr_q};
          fault_elem_q  <= flight_elem_q;
          en_q          <= en_q & keep_flight;
        end
        if (finish_group) begin
          held_q  <= 1'b0;
          group_q <= group_q + 1'b1;
          if (last_group) begin
            active_q <= 1'b0;
          end
        end
      end

      // ---------------------------------------------------------------- register reads
      if (rd_take && rd_index_o) begin
        idx_pend_q  <= 1'b1;
        idx_group_q <= idx_group;
        idx_have_q  <= 1'b0;
      end
      if (rd_take && !rd_index_o) begin
        data_asked_q <= 1'b1;
      end
      if (idx_valid_i) begin
        idx_pend_q <= 1'b0;
        idx_have_q <= 1'b1;
      end

      // ---------------------------------------------------------------- requests in flight
      if (ans_valid_i) begin
        flight_q <= 1'b0;
      end
      if (sent) begin
        flight_q       <= 1'b1;
        flight_local_q <= send_local;
        flight_elem_q  <= elem_q[NK_VSTART_W-1:0];
        flight_addr_q  <= elem_addr;
        flight_id_q    <= free_id;
      end
      if (sent && send_remote && !store_q) begin
        id_busy_q[free_id]   <= 1'b1;
        id_offset_q[free_id] <= offset;
        id_lane_q[free_id]   <= elem_addr[3:0];
      end
      if (answer_fault && !flight_local_q && !store_q) begin
        id_busy_q[flight_id_q] <= 1'b0;
      end
      if (rsp_take) begin
        id_busy_q[rsp_slot] <= 1'b0;
      end

      // a local read's data follows its grant by two cycles
      local1_q        <= lgrant_i;
      local1_offset_q <= lgrant_offset_i;
      local1_lane_q   <= lgrant_lane_i;
      local2_q        <= local1_q;
      local2_offset_q <= local1_offset_q;
      local2_lane_q   <= local1_lane_q;
      if (load_open && !start_i) begin
        got_q <= ~(group_en_i & keep);
      end else begin
        got_q <= got_q | rsp_bytes | local_bytes | (answer_fault ? ~keep_flight : {GROUP_BYTES{1'b0}});
      end

      // ---------------------------------------------------------------- load range
      if (ans_valid_i && !ans_fault_i && !store_q) begin
        range_any_q <= 1'b1;
        if (!range_any_q || (flight_addr_q < range_lo_o)) begin
          range_lo_o <= flight_addr_q;
        end
        if (!range_any_q || (flight_last > range_hi_o)) begin
          range_hi_o <= flight_last;
        end
      end
    end
  end

  // ---------------------------------------------------------------- report
  always @(*) begin
    rep_fault_o = fault_q;
    rep_cause_o = fault_cause_q;
    rep_tval_o  = fault_tval_q;
    rep_elem_o  = fault_elem_q;
  end

  // Group bytes and the index buffer load through clock gates of their own.
  wire st_take = st_valid_i && st_ready_o;
  wire clk_index;
  genvar byte_index;

  generate
    for (byte_index = 0; byte_index < GROUP_BYTES; byte_index = byte_index + 1) begin : g_byte
      wire clk_byte;
      reg [7:0] byte_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (st_take || rsp_bytes[byte_index] || local_bytes[byte_index]),
          .clk_o(clk_byte)
      );

      always @(posedge clk_byte) begin
        if (rsp_bytes[byte_index]) begin
          byte_q <= rsp_group[byte_index*8+:8];
        end else if (local_bytes[byte_index]) begin
          byte_q <= local_group[byte_index*8+:8];
        end else begin
          byte_q <= st_data_i[byte_index*8+:8];
        end
      end

      assign data_q[byte_index*8+:8] = byte_q;
    end
  endgenerate

  nk_clk_gate u_index_gate (
      .clk_i(clk_i),
      .en_i (idx_valid_i),
      .clk_o(clk_index)
  );

  always @(posedge clk_index) begin
    idx_buf_q <= idx_data_i;
  end

  wire unused_rsp = ^rsp_shifted[BEAT_W-1:64];

endmodule
