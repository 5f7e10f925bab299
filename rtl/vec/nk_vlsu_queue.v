// ============================================================================
// nk_vlsu_queue.v : checked vector memory instructions and their ranges
// ============================================================================

module nk_vlsu_queue (
    clk_i,
    rst_ni,
    tile_id_i,
    cfg_i,
    pmp_cfg_i,
    pmp_addr_i,
    priv_u_i,
    store_wait_i,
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
    busy_o,
    ext_start_i,
    ext_store_i,
    ext_eew_i,
    ext_valid_i,
    ext_end_i,
    ext_addr_i,
    ext_elem_i,
    ext_res_valid_o,
    ext_res_fault_o,
    ext_res_cause_o,
    ext_res_tval_o,
    ext_res_elem_o,
    rep_valid_i,
    rep_fault_i,
    rep_cause_i,
    rep_tval_i,
    rep_elem_i,
    range_valid_i,
    range_lo_i,
    range_hi_i,
    check_idle_o,
    prep_valid_o,
    prep_take_i,
    prep_store_o,
    prep_local_o,
    prep_stride_o,
    prep_index_o,
    prep_index_eew_o,
    prep_index_vreg_o,
    prep_eew_o,
    prep_base_o,
    prep_base_high_o,
    prep_step_o,
    prep_lob_o,
    prep_hib_o,
    prep_g0_o,
    prep_gend_o,
    prep_addr_o,
    prep_lo_word_o,
    prep_hi_word_o,
    pop_i,
    pop_store_i
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"
  `include "nk_vec.vh"

  localparam WORD_ADDR_W = NK_PADDR_W - NK_BANK_LSB;
  localparam GROUP_LSB = 5;
  localparam GROUPS_W = 5;
  localparam BOFF_W = 10;
  localparam PMP_W = 304;
  localparam QD = 4;
  localparam QP_W = 2;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire [63:0] pmp_cfg_i;
  input wire [PMP_W-1:0] pmp_addr_i;
  input wire priv_u_i;
  input wire store_wait_i;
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
  output wire busy_o;
  input wire ext_start_i;
  input wire ext_store_i;
  input wire [1:0] ext_eew_i;
  input wire ext_valid_i;
  input wire ext_end_i;
  input wire [63:0] ext_addr_i;
  input wire [NK_VSTART_W-1:0] ext_elem_i;
  output wire ext_res_valid_o;
  output wire ext_res_fault_o;
  output wire [3:0] ext_res_cause_o;
  output wire [63:0] ext_res_tval_o;
  output wire [NK_VSTART_W-1:0] ext_res_elem_o;
  input wire rep_valid_i;
  input wire rep_fault_i;
  input wire [3:0] rep_cause_i;
  input wire [63:0] rep_tval_i;
  input wire [NK_VSTART_W-1:0] rep_elem_i;
  input wire range_valid_i;
  input wire [NK_PADDR_W-1:0] range_lo_i;
  input wire [NK_PADDR_W-1:0] range_hi_i;
  output wire check_idle_o;
  output reg prep_valid_o;
  input wire prep_take_i;
  output wire prep_store_o;
  output wire prep_local_o;
  output wire prep_stride_o;
  output wire prep_index_o;
  output wire [1:0] prep_index_eew_o;
  output wire [4:0] prep_index_vreg_o;
  output wire [1:0] prep_eew_o;
  output wire [NK_PADDR_W-1:0] prep_base_o;
  output wire [63-NK_PADDR_W:0] prep_base_high_o;
  output wire [63:0] prep_step_o;
  output reg [BOFF_W-1:0] prep_lob_o;
  output reg [BOFF_W-1:0] prep_hib_o;
  output reg [GROUPS_W-1:0] prep_g0_o;
  output reg [GROUPS_W-1:0] prep_gend_o;
  output reg [NK_PADDR_W-1:0] prep_addr_o;
  output reg [WORD_ADDR_W-1:0] prep_lo_word_o;
  output reg [WORD_ADDR_W-1:0] prep_hi_word_o;
  input wire pop_i;
  input wire pop_store_i;

  // ==========================================================================
  // Instruction queue
  // ==========================================================================

  reg [QD-1:0] q_store;
  wire [1:0] q_eew[0:QD-1];
  wire [NK_PADDR_W-1:0] q_base[0:QD-1];
  wire [NK_VSTART_W-1:0] q_vstart[0:QD-1];
  wire [NK_VL_W-1:0] q_evl[0:QD-1];
  reg [QD-1:0] q_checked;
  reg [QD-1:0] q_local;
  reg [QD-1:0] q_stride;
  reg [QD-1:0] q_defer;
  wire [63:0] q_step[0:QD-1];
  reg [QD-1:0] q_index;
  wire [6:0] q_index_reg[0:QD-1];
  wire [63-NK_PADDR_W:0] q_base_high[0:QD-1];

  reg [QP_W-1:0] q_tail_q;
  reg [QP_W:0] q_count_q;
  reg [QP_W-1:0] q_exec_q;
  reg [QP_W-1:0] q_chk_q;
  reg [QP_W:0] q_pend_q;
  reg [QP_W-1:0] prep_idx_q;
  reg [QP_W:0] ld_count_q;
  reg [QP_W:0] st_count_q;

  wire chk_ready;
  wire chk_busy;
  wire res_valid;
  wire res_defer;
  wire res_ext;
  wire res_fault;
  wire [3:0] res_cause;
  wire [63:0] res_tval;
  wire [NK_VSTART_W-1:0] res_elem;
  wire res_local;
  wire strided = ck_mode_i == NK_VMODE_STRIDE;
  wire indexed = ck_mode_i == NK_VMODE_INDEX;

  // A check starts only once every scalar store of the core is acknowledged,
  // so the instruction retires after the stores older than it are done.
  // Strided and indexed accesses are queued as checked, and so is a
  // unit-stride access whose range check is deferred. The element engine
  // checks their active elements once the mask and index registers can be
  // read, runs the access and reports the result, and the core waits for it
  // at WB as for any other check. No younger check can start meanwhile.
  wire ck_room = (q_count_q < QD) && !store_wait_i;
  wire [3:0] ck_eb = 4'd1 << ck_eew_i;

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
      .req_valid_i (ck_valid_i && ck_room && !indexed && !strided),
      .req_ready_o (chk_ready),
      .req_store_i (ck_store_i),
      .req_eew_i   (ck_eew_i),
      .req_base_i  (ck_base_i),
      .req_vstart_i(ck_vstart_i),
      .req_evl_i   (ck_evl_i),
      .ext_start_i (ext_start_i),
      .ext_store_i (ext_store_i),
      .ext_eew_i   (ext_eew_i),
      .ext_valid_i (ext_valid_i),
      .ext_end_i   (ext_end_i),
      .ext_addr_i  (ext_addr_i),
      .ext_elem_i  (ext_elem_i),
      .busy_o      (chk_busy),
      .res_valid_o (res_valid),
      .res_defer_o (res_defer),
      .res_ext_o   (res_ext),
      .res_fault_o (res_fault),
      .res_cause_o (res_cause),
      .res_tval_o  (res_tval),
      .res_elem_o  (res_elem),
      .res_local_o (res_local)
  );

  // A fault-only-first load traps only at element 0. A later fault trims vl
  // to the faulting element instead, and the load stops there.
  reg chk_ff_q;
  wire core_valid = (res_valid && !res_ext) || rep_valid_i;
  wire core_fault = rep_valid_i ? rep_fault_i : res_fault;
  wire [NK_VSTART_W-1:0] core_elem = rep_valid_i ? rep_elem_i : res_elem;
  wire chk_trim = core_fault && chk_ff_q && (core_elem != {NK_VSTART_W{1'b0}});

  assign vm_chk_valid_o  = core_valid;
  assign vm_chk_fault_o  = core_fault && !chk_trim;
  assign vm_chk_trim_o   = chk_trim;
  assign vm_chk_cause_o  = rep_valid_i ? rep_cause_i : res_cause;
  assign vm_chk_tval_o   = rep_valid_i ? rep_tval_i : res_tval;
  assign vm_chk_elem_o   = core_elem;

  assign ext_res_valid_o = res_valid && res_ext;
  assign ext_res_fault_o = res_fault;
  assign ext_res_cause_o = res_cause;
  assign ext_res_tval_o  = res_tval;
  assign ext_res_elem_o  = res_elem;
  assign busy_o          = (q_count_q != 0) || chk_busy;
  assign check_idle_o    = !chk_busy;

  // ==========================================================================
  // Load range for the ordering rules
  // ==========================================================================

  // The range covers every load accepted since vm_ld_pending_o last fell,
  // which is a superset of the pending loads. A strided or indexed load
  // joins it with the bytes of the elements it accessed, which the element
  // engine gives in the cycle before its report, so the range is in place
  // when the core retires the load. Until then the core is held.
  reg ld_new_q;
  reg [NK_PADDR_W-1:0] ld_new_lo_q;
  reg [NK_PADDR_W-1:0] ld_new_hi_q;
  reg [NK_PADDR_W-1:0] ld_lo_q;
  reg [NK_PADDR_W-1:0] ld_hi_q;
  reg ld_range_q;

  wire [12:0] ck_lob = {4'd0, ck_vstart_i} << ck_eew_i;
  wire [12:0] ck_hib = {3'd0, ck_evl_i} << ck_eew_i;
  wire [NK_PADDR_W:0] ck_end = {1'b0, ck_base_i[NK_PADDR_W-1:0]} + {28'd0, ck_hib} - 1'b1;

  // A range that reaches past 2^40, or a base above it, is kept as the whole
  // space, because the 40-bit ends would wrap below the bytes it covers.
  wire ck_wrap = ck_end[NK_PADDR_W] || (ck_base_i[63:NK_PADDR_W] != {(64 - NK_PADDR_W) {1'b0}});
  wire [NK_PADDR_W-1:0] ck_lo = ck_wrap ? {NK_PADDR_W{1'b0}}
                                        : ck_base_i[NK_PADDR_W-1:0] + {27'd0, ck_lob};
  wire [NK_PADDR_W-1:0] ck_hi = ck_wrap ? {NK_PADDR_W{1'b1}} : ck_end[NK_PADDR_W-1:0];

  wire [NK_PADDR_W-1:0] merge_lo = range_valid_i ? range_lo_i : ld_new_lo_q;
  wire [NK_PADDR_W-1:0] merge_hi = range_valid_i ? range_hi_i : ld_new_hi_q;

  assign vm_ld_pending_o = ld_count_q != 0;
  assign vm_st_pending_o = st_count_q != 0;
  assign vm_ld_lo_o      = ld_range_q ? ld_lo_q : {NK_PADDR_W{1'b0}};
  assign vm_ld_hi_o      = ld_range_q ? ld_hi_q : {NK_PADDR_W{1'b1}};

  // ==========================================================================
  // Store range for the ordering rules
  // ==========================================================================

  // Unit-stride stores join from the same registers as loads, one cycle
  // after they are taken. A strided or indexed store opens the range to the
  // whole space until no store is pending, because its element bytes are
  // known only in execution.
  reg st_new_q;
  reg [NK_PADDR_W-1:0] st_lo_q;
  reg [NK_PADDR_W-1:0] st_hi_q;
  reg st_range_q;
  reg st_wide_q;

  // A store that is joining the range shows the whole space for that cycle,
  // because the core may release it from WB before its bytes are in the
  // registers.
  wire st_shown = st_range_q && !st_wide_q && !st_new_q;

  assign vm_st_lo_o = st_shown ? st_lo_q : {NK_PADDR_W{1'b0}};
  assign vm_st_hi_o = st_shown ? st_hi_q : {NK_PADDR_W{1'b1}};

  // ==========================================================================
  // Preparation of the next instruction
  // ==========================================================================

  // The groups and bank words of the next instruction are worked out while
  // the current one runs.
  wire [NK_VL_W-1:0] pe_evl = q_evl[q_exec_q];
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
  wire prep_want = !prep_valid_o && (q_pend_q != 0) && q_checked[q_exec_q];

  assign prep_store_o  = q_store[prep_idx_q];
  assign prep_local_o  = q_local[prep_idx_q];
  assign prep_stride_o = q_stride[prep_idx_q] || q_index[prep_idx_q] || q_defer[prep_idx_q];
  assign prep_index_o = q_index[prep_idx_q];
  assign prep_index_eew_o = q_index_reg[prep_idx_q][6:5];
  assign prep_index_vreg_o = q_index_reg[prep_idx_q][4:0];
  assign prep_base_high_o = q_base_high[prep_idx_q];
  assign prep_eew_o    = q_eew[prep_idx_q];
  assign prep_base_o   = q_base[prep_idx_q];
  assign prep_step_o   = q_step[prep_idx_q];

  // ==========================================================================
  // State
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_tail_q     <= {QP_W{1'b0}};
      q_count_q    <= {(QP_W + 1) {1'b0}};
      q_exec_q     <= {QP_W{1'b0}};
      q_chk_q      <= {QP_W{1'b0}};
      q_pend_q     <= {(QP_W + 1) {1'b0}};
      q_checked    <= {QD{1'b0}};
      q_stride     <= {QD{1'b0}};
      q_defer      <= {QD{1'b0}};
      q_index      <= {QD{1'b0}};
      q_store      <= {QD{1'b0}};
      q_local      <= {QD{1'b0}};
      ld_count_q   <= {(QP_W + 1) {1'b0}};
      st_count_q   <= {(QP_W + 1) {1'b0}};
      ld_new_q     <= 1'b0;
      chk_ff_q     <= 1'b0;
      ld_range_q   <= 1'b0;
      st_new_q     <= 1'b0;
      st_range_q   <= 1'b0;
      st_wide_q    <= 1'b0;
      prep_valid_o <= 1'b0;
      prep_idx_q   <= {QP_W{1'b0}};
    end else begin

      // ---------------------------------------------------------------- queue
      if (ck_take) begin
        q_store[q_tail_q]   <= ck_store_i;
        q_checked[q_tail_q] <= indexed || strided;
        q_local[q_tail_q]   <= 1'b0;
        q_stride[q_tail_q]  <= strided;
        q_defer[q_tail_q]   <= 1'b0;
        q_index[q_tail_q]   <= indexed;
        q_chk_q             <= q_tail_q;
        chk_ff_q            <= ck_mode_i == NK_VMODE_FF;
        q_tail_q            <= q_tail_q + 1'b1;
      end
      if (res_valid && !res_ext) begin
        q_checked[q_chk_q] <= 1'b1;
        q_local[q_chk_q]   <= res_local;
      end
      if (res_defer) begin
        q_checked[q_chk_q] <= 1'b1;
        q_defer[q_chk_q]   <= 1'b1;
      end
      q_count_q <= q_count_q + {{QP_W{1'b0}}, ck_take} - {{QP_W{1'b0}}, pop_i};
      q_pend_q <= q_pend_q + {{QP_W{1'b0}}, ck_take} - {{QP_W{1'b0}}, prep_take_i};
      ld_count_q <= ld_count_q + {{QP_W{1'b0}}, ck_take && !ck_store_i}
                               - {{QP_W{1'b0}}, pop_i && !pop_store_i};
      st_count_q <= st_count_q + {{QP_W{1'b0}}, ck_take && ck_store_i}
                               - {{QP_W{1'b0}}, pop_i && pop_store_i};

      // ---------------------------------------------------------------- load range
      ld_new_q <= ck_take && !ck_store_i && !strided && !indexed;
      if (ld_new_q || range_valid_i) begin
        if (!ld_range_q || (merge_lo < ld_lo_q)) begin
          ld_lo_q <= merge_lo;
        end
        if (!ld_range_q || (merge_hi > ld_hi_q)) begin
          ld_hi_q <= merge_hi;
        end
        ld_range_q <= 1'b1;
      end else if (ld_count_q == 0) begin
        ld_range_q <= 1'b0;
      end

      // ---------------------------------------------------------------- store range
      st_new_q <= ck_take && ck_store_i && !strided && !indexed;
      if (st_new_q) begin
        st_range_q <= 1'b1;
      end else if (st_count_q == 0) begin
        st_range_q <= 1'b0;
      end
      if (ck_take && ck_store_i && (strided || indexed)) begin
        st_wide_q <= 1'b1;
      end else if (st_count_q == 0) begin
        st_wide_q <= 1'b0;
      end

      // ---------------------------------------------------------------- preparation
      if (prep_want) begin
        prep_valid_o <= 1'b1;
        prep_idx_q   <= q_exec_q;
      end
      if (prep_take_i) begin
        prep_valid_o <= 1'b0;
        q_exec_q     <= q_exec_q + 1'b1;
      end
    end
  end

  // Queue entries, the new load range and the prepared fields load through
  // clock gates of their own.
  genvar entry;
  generate
    for (entry = 0; entry < QD; entry = entry + 1) begin : g_entry
      localparam [QP_W-1:0] ENTRY_ID = entry;
      wire clk_entry;
      reg [1:0] eew_q;
      reg [NK_PADDR_W-1:0] base_q;
      reg [63:0] step_q;
      reg [6:0] index_reg_q;
      reg [63-NK_PADDR_W:0] base_high_q;
      reg [NK_VSTART_W-1:0] vstart_q;
      reg [NK_VL_W-1:0] evl_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (ck_take && (q_tail_q == ENTRY_ID)),
          .clk_o(clk_entry)
      );

      always @(posedge clk_entry) begin
        eew_q       <= ck_eew_i;
        base_q      <= ck_base_i[NK_PADDR_W-1:0];
        step_q      <= strided ? ck_stride_i : {60'd0, ck_eb};
        index_reg_q <= ck_index_i;
        base_high_q <= ck_base_i[63:NK_PADDR_W];
        vstart_q    <= ck_vstart_i;
        evl_q       <= ck_evl_i;
      end

      assign q_eew[entry]       = eew_q;
      assign q_base[entry]      = base_q;
      assign q_step[entry]      = step_q;
      assign q_index_reg[entry] = index_reg_q;
      assign q_base_high[entry] = base_high_q;
      assign q_vstart[entry]    = vstart_q;
      assign q_evl[entry]       = evl_q;
    end
  endgenerate

  wire clk_new;
  wire clk_prep;

  nk_clk_gate u_new_gate (
      .clk_i(clk_i),
      .en_i (ck_take),
      .clk_o(clk_new)
  );

  nk_clk_gate u_prep_gate (
      .clk_i(clk_i),
      .en_i (prep_want),
      .clk_o(clk_prep)
  );

  always @(posedge clk_new) begin
    ld_new_lo_q <= ck_lo;
    ld_new_hi_q <= ck_hi;
  end

  always @(posedge clk_i) begin
    if (st_new_q) begin
      if (!st_range_q || (ld_new_lo_q < st_lo_q)) begin
        st_lo_q <= ld_new_lo_q;
      end
      if (!st_range_q || (ld_new_hi_q > st_hi_q)) begin
        st_hi_q <= ld_new_hi_q;
      end
    end
  end

  always @(posedge clk_prep) begin
    prep_lob_o     <= pe_lob;
    prep_hib_o     <= pe_hib;
    prep_g0_o      <= pe_g0;
    prep_gend_o    <= pe_gend;
    prep_addr_o    <= q_base[q_exec_q] + {{(NK_PADDR_W - GROUPS_W - GROUP_LSB) {1'b0}}, pe_g0, 5'd0};
    prep_lo_word_o <= pe_lo_w;
    prep_hi_word_o <= pe_hi_w;
  end

endmodule
