// ============================================================================
// nk_core_lsu.v : load table, store count and core data port
// ============================================================================

module nk_core_lsu (
    clk_i,
    rst_ni,
    m_valid_i,
    m_op_i,
    m_size_i,
    m_addr_i,
    m_wdata_i,
    m_rd_i,
    m_unsigned_i,
    m_check_i,
    m_defer_i,
    m_hs_o,
    pend_o,
    pend_shown_o,
    pend_hs_o,
    pend_kill_i,
    hold_i,
    vm_ld_pending_i,
    vm_st_pending_i,
    vm_ld_lo_i,
    vm_ld_hi_i,
    vm_st_lo_i,
    vm_st_hi_i,
    dreq_valid_o,
    dreq_ready_i,
    dreq_op_o,
    dreq_size_o,
    dreq_addr_o,
    dreq_wdata_o,
    dreq_id_o,
    dreq_check_o,
    dreq_fault_i,
    drsp_valid_i,
    drsp_store_i,
    drsp_id_i,
    drsp_data_i,
    drsp_err_i,
    dgrant_i,
    dgrant_id_i,
    vr_valid_i,
    vr_ready_o,
    vr_rd_i,
    vr_data_i,
    vr_set_i,
    vr_set_rd_i,
    busy_mask_o,
    due_mask_o,
    now_mask_o,
    vr_mask_o,
    late_we_o,
    late_rd_o,
    late_data_o,
    due_data_o,
    lt_empty_o,
    st_zero_o,
    idle_o,
    st_pending_o,
    resv_valid_o,
    resv_addr_o,
    resv_clear_i
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"

  // ---------------------------------------------------------------- geometry
  localparam LT_ENTRIES = 4;
  localparam ST_CNT_W = 6;
  localparam REGS = 32;

  input wire clk_i;
  input wire rst_ni;
  input wire m_valid_i;
  input wire [NK_OP_W-1:0] m_op_i;
  input wire [NK_SIZE_W-1:0] m_size_i;
  input wire [NK_PADDR_W-1:0] m_addr_i;
  input wire [63:0] m_wdata_i;
  input wire [4:0] m_rd_i;
  input wire m_unsigned_i;
  input wire m_check_i;
  input wire m_defer_i;
  output wire m_hs_o;
  output wire pend_o;
  output wire pend_shown_o;
  output wire pend_hs_o;
  input wire pend_kill_i;
  input wire hold_i;
  input wire vm_ld_pending_i;
  input wire vm_st_pending_i;
  input wire [NK_PADDR_W-1:0] vm_ld_lo_i;
  input wire [NK_PADDR_W-1:0] vm_ld_hi_i;
  input wire [NK_PADDR_W-1:0] vm_st_lo_i;
  input wire [NK_PADDR_W-1:0] vm_st_hi_i;
  output wire dreq_valid_o;
  input wire dreq_ready_i;
  output wire [NK_OP_W-1:0] dreq_op_o;
  output wire [NK_SIZE_W-1:0] dreq_size_o;
  output wire [NK_PADDR_W-1:0] dreq_addr_o;
  output wire [63:0] dreq_wdata_o;
  output wire [NK_LOAD_ID_W-1:0] dreq_id_o;
  output wire dreq_check_o;
  input wire dreq_fault_i;
  input wire drsp_valid_i;
  input wire drsp_store_i;
  input wire [NK_LOAD_ID_W-1:0] drsp_id_i;
  input wire [63:0] drsp_data_i;
  input wire drsp_err_i;
  input wire dgrant_i;
  input wire [1:0] dgrant_id_i;
  input wire vr_valid_i;
  output wire vr_ready_o;
  input wire [4:0] vr_rd_i;
  input wire [63:0] vr_data_i;
  input wire vr_set_i;
  input wire [4:0] vr_set_rd_i;
  output reg [REGS-1:0] busy_mask_o;
  output reg [REGS-1:0] due_mask_o;
  output reg [REGS-1:0] now_mask_o;
  output wire [REGS-1:0] vr_mask_o;
  output wire late_we_o;
  output wire [4:0] late_rd_o;
  output wire [63:0] late_data_o;
  output wire [63:0] due_data_o;
  output wire lt_empty_o;
  output wire st_zero_o;
  output wire idle_o;
  output wire st_pending_o;
  output reg resv_valid_o;
  output reg [NK_PADDR_W-1:0] resv_addr_o;
  input wire resv_clear_i;

  // ---------------------------------------------------------------- load table
  reg     [  LT_ENTRIES-1:0] lt_valid_q;
  reg     [  LT_ENTRIES-1:0] lt_atomic_q;
  reg     [  LT_ENTRIES-1:0] lt_sc_q;
  reg     [  LT_ENTRIES-1:0] lt_unsigned_q;
  reg     [  LT_ENTRIES-1:0] lt_due_q;
  reg     [  LT_ENTRIES-1:0] lt_now_q;
  reg     [             4:0] lt_rd_q                                      [0:LT_ENTRIES-1];
  reg     [             1:0] lt_size_q                                    [0:LT_ENTRIES-1];
  reg     [             2:0] lt_offset_q                                  [0:LT_ENTRIES-1];
  reg     [    ST_CNT_W-1:0] st_count_q;

  // ---------------------------------------------------------------- pending request
  reg                        pd_valid_q;
  reg                        pd_shown_q;
  reg     [     NK_OP_W-1:0] pd_op_q;
  reg     [   NK_SIZE_W-1:0] pd_size_q;
  reg     [  NK_PADDR_W-1:0] pd_addr_q;
  reg     [            63:0] pd_wdata_q;
  reg     [             4:0] pd_rd_q;
  reg                        pd_unsigned_q;
  reg                        pd_check_q;
  reg     [NK_LOAD_ID_W-1:0] pd_id_q;

  integer                    i_free;
  integer                    i_now;
  integer                    i_reset;
  integer                    i_view;

  // ---------------------------------------------------------------- free entry
  reg     [NK_LOAD_ID_W-1:0] free_id;
  wire                       lt_full = (lt_valid_q == {LT_ENTRIES{1'b1}});

  always @(*) begin
    free_id = {NK_LOAD_ID_W{1'b0}};
    for (i_free = LT_ENTRIES - 1; i_free >= 0; i_free = i_free - 1) begin
      if (!lt_valid_q[i_free]) begin
        free_id = i_free[NK_LOAD_ID_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- issue rules
  wire amo_busy = ((lt_valid_q & lt_atomic_q) != {LT_ENTRIES{1'b0}});
  wire st_zero = (st_count_q == {ST_CNT_W{1'b0}});
  wire lt_empty = (lt_valid_q == {LT_ENTRIES{1'b0}});

  function issue_ok;
    input [NK_OP_W-1:0] op;
    input [NK_SIZE_W-1:0] size;
    input [NK_PADDR_W-1:0] addr;
    input blocked;
    input full;
    input drained;
    input ld_pending;
    input st_pending;
    input [NK_PADDR_W-1:0] ld_lo;
    input [NK_PADDR_W-1:0] ld_hi;
    input [NK_PADDR_W-1:0] st_lo;
    input [NK_PADDR_W-1:0] st_hi;
    reg [NK_PADDR_W-1:0] last;
    reg                  ld_overlap;
    reg                  st_overlap;
    begin
      last       = addr | ((40'd1 << size) - 40'd1);
      ld_overlap = ld_pending && (addr <= ld_hi) && (last >= ld_lo);
      st_overlap = st_pending && (addr <= st_hi) && (last >= st_lo);
      if (blocked) begin
        issue_ok = 1'b0;
      end else if (op == NK_OP_READ) begin
        issue_ok = !full && !ld_overlap && !st_overlap;
      end else if (op == NK_OP_WRITE) begin
        issue_ok = !ld_pending && !st_pending;
      end else begin
        issue_ok = drained && !ld_pending && !st_pending;
      end
    end
  endfunction

  assign dreq_op_o    = pd_valid_q ? pd_op_q : m_op_i;
  assign dreq_size_o  = pd_valid_q ? pd_size_q : m_size_i;
  assign dreq_addr_o  = pd_valid_q ? pd_addr_q : m_addr_i;
  assign dreq_wdata_o = pd_valid_q ? pd_wdata_q : m_wdata_i;
  assign dreq_id_o    = (pd_valid_q && pd_shown_q) ? pd_id_q : free_id;
  assign dreq_check_o = pd_valid_q ? pd_check_q : m_check_i;

  // One check of the shown request serves both sources, so the range
  // compares are built once.
  wire show_ok = issue_ok(
      dreq_op_o,
      dreq_size_o,
      dreq_addr_o,
      hold_i || amo_busy,
      lt_full,
      lt_empty && st_zero,
      vm_ld_pending_i,
      vm_st_pending_i,
      vm_ld_lo_i,
      vm_ld_hi_i,
      vm_st_lo_i,
      vm_st_hi_i
  );

  wire pd_show = pd_valid_q && (pd_shown_q || (!pend_kill_i && show_ok));
  wire m_show = !pd_valid_q && m_valid_i && !m_defer_i && show_ok;

  assign dreq_valid_o = pd_show || m_show;

  wire hs = dreq_valid_o && dreq_ready_i;
  wire hs_ok = hs && !dreq_fault_i;
  wire [4:0] hs_rd = pd_valid_q ? pd_rd_q : m_rd_i;
  wire hs_uns = pd_valid_q ? pd_unsigned_q : m_unsigned_i;
  wire hs_write = (dreq_op_o == NK_OP_WRITE);
  wire hs_entry = hs_ok && !hs_write && !dreq_check_o;

  assign m_hs_o       = m_show && dreq_ready_i;
  assign pend_hs_o    = pd_show && dreq_ready_i;
  assign pend_o       = pd_valid_q;
  assign pend_shown_o = pd_valid_q && pd_shown_q;

  // ---------------------------------------------------------------- pending register
  // A MEM-stage request that is not taken moves to WB with its instruction
  // and is shown from here, so the port's ready never stalls the pipeline.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pd_valid_q    <= 1'b0;
      pd_shown_q    <= 1'b0;
      pd_op_q       <= NK_OP_READ;
      pd_size_q     <= NK_SZ_1;
      pd_rd_q       <= 5'd0;
      pd_unsigned_q <= 1'b0;
      pd_check_q    <= 1'b0;
      pd_id_q       <= {NK_LOAD_ID_W{1'b0}};
    end else if (pd_valid_q) begin
      if (pend_hs_o || (pend_kill_i && !pd_shown_q)) begin
        pd_valid_q <= 1'b0;
        pd_shown_q <= 1'b0;
      end else if (pd_show) begin
        pd_shown_q <= 1'b1;
        pd_id_q    <= dreq_id_o;
      end
    end else if (m_valid_i && !m_hs_o) begin
      pd_valid_q    <= 1'b1;
      pd_shown_q    <= m_show;
      pd_op_q       <= m_op_i;
      pd_size_q     <= m_size_i;
      pd_rd_q       <= m_rd_i;
      pd_unsigned_q <= m_unsigned_i;
      pd_check_q    <= m_check_i;
      pd_id_q       <= free_id;
    end
  end

  // The address and data are read only while pd_valid_q is set.
  wire clk_pend;

  nk_clk_gate u_pend_gate (
      .clk_i(clk_i),
      .en_i (!pd_valid_q && m_valid_i && !m_hs_o),
      .clk_o(clk_pend)
  );

  always @(posedge clk_pend) begin
    pd_addr_q  <= m_addr_i;
    pd_wdata_q <= m_wdata_i;
  end

  // ---------------------------------------------------------------- response data
  function [63:0] align;
    input [63:0] data;
    input [2:0] offset;
    input [1:0] size;
    input is_unsigned;
    reg [63:0] shifted;
    begin
      shifted = data >> {offset, 3'b000};
      case (size)
        2'd0: align = {{56{shifted[7] && !is_unsigned}}, shifted[7:0]};
        2'd1: align = {{48{shifted[15] && !is_unsigned}}, shifted[15:0]};
        2'd2: align = {{32{shifted[31] && !is_unsigned}}, shifted[31:0]};
        default: align = shifted;
      endcase
    end
  endfunction

  wire        rsp_load = drsp_valid_i && !drsp_store_i;
  reg  [63:0] rsp_value;

  always @(*) begin
    if (lt_sc_q[drsp_id_i]) begin
      rsp_value = {63'd0, drsp_data_i[0]};
    end else begin
      rsp_value = align(drsp_data_i, lt_offset_q[drsp_id_i], lt_size_q[drsp_id_i],
                        lt_unsigned_q[drsp_id_i]);
    end
    if (drsp_err_i) begin
      rsp_value = 64'd0;
    end
  end

  // The entry answered this cycle under the two-cycle rule is known a cycle
  // ahead, so the value forwarded to EX is aligned with registered controls
  // and drsp_id_i stays off that path. Such an entry is always a plain load.
  reg [2:0] now_offset;
  reg [1:0] now_size;
  reg       now_unsigned;

  always @(*) begin
    now_offset   = 3'd0;
    now_size     = 2'd0;
    now_unsigned = 1'b0;
    for (i_now = 0; i_now < LT_ENTRIES; i_now = i_now + 1) begin
      if (lt_now_q[i_now]) begin
        now_offset   = lt_offset_q[i_now];
        now_size     = lt_size_q[i_now];
        now_unsigned = lt_unsigned_q[i_now];
      end
    end
  end

  assign due_data_o = align(drsp_data_i, now_offset, now_size, now_unsigned);

  // ---------------------------------------------------------------- load table update
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lt_valid_q    <= {LT_ENTRIES{1'b0}};
      lt_atomic_q   <= {LT_ENTRIES{1'b0}};
      lt_sc_q       <= {LT_ENTRIES{1'b0}};
      lt_unsigned_q <= {LT_ENTRIES{1'b0}};
      lt_due_q      <= {LT_ENTRIES{1'b0}};
      lt_now_q      <= {LT_ENTRIES{1'b0}};
      for (i_reset = 0; i_reset < LT_ENTRIES; i_reset = i_reset + 1) begin
        lt_rd_q[i_reset]     <= 5'd0;
        lt_size_q[i_reset]   <= 2'd0;
        lt_offset_q[i_reset] <= 3'd0;
      end
    end else begin
      lt_now_q <= lt_due_q;
      lt_due_q <= {LT_ENTRIES{1'b0}};

      if (rsp_load) begin
        lt_valid_q[drsp_id_i] <= 1'b0;
      end

      // A local load is answered exactly two cycles after the tile port
      // grants it, which may be some cycles after its handshake.
      if (dgrant_i) begin
        lt_due_q[dgrant_id_i] <= 1'b1;
      end

      if (hs_entry) begin
        lt_valid_q[dreq_id_o]    <= 1'b1;
        lt_atomic_q[dreq_id_o]   <= (dreq_op_o != NK_OP_READ);
        lt_sc_q[dreq_id_o]       <= (dreq_op_o == NK_OP_SC);
        lt_unsigned_q[dreq_id_o] <= hs_uns;
        lt_rd_q[dreq_id_o]       <= hs_rd;
        lt_size_q[dreq_id_o]     <= dreq_size_o[1:0];
        lt_offset_q[dreq_id_o]   <= dreq_addr_o[2:0];
      end
    end
  end

  // ---------------------------------------------------------------- store count
  wire st_inc = hs_ok && hs_write;
  wire st_dec = drsp_valid_i && drsp_store_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_count_q <= {ST_CNT_W{1'b0}};
    end else if (st_inc && !st_dec) begin
      st_count_q <= st_count_q + 1'b1;
    end else if (st_dec && !st_inc) begin
      st_count_q <= st_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------- reservation
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_o <= 1'b0;
    end else if (hs_entry && (dreq_op_o == NK_OP_LR)) begin
      resv_valid_o <= 1'b1;
    end else if (resv_clear_i) begin
      resv_valid_o <= 1'b0;
    end
  end

  // Read only with resv_valid_o, so not reset
  wire clk_resv;

  nk_clk_gate u_resv_gate (
      .clk_i(clk_i),
      .en_i (hs_entry && (dreq_op_o == NK_OP_LR)),
      .clk_o(clk_resv)
  );

  always @(posedge clk_resv) begin
    resv_addr_o <= dreq_addr_o;
  end

  // ---------------------------------------------------------------- vector scalar results
  // Results from nk_vseq wait in one register for a cycle without a load
  // response, because the late write port takes one value per cycle.
  reg  [REGS-1:0] vr_busy_q;
  reg             vb_valid_q;
  reg  [     4:0] vb_rd_q;
  reg  [    63:0] vb_data_q;

  wire            vb_write = vb_valid_q && !rsp_load;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_valid_q <= 1'b0;
      vb_rd_q    <= 5'd0;
      vr_busy_q  <= {REGS{1'b0}};
    end else begin
      if (vb_write) begin
        vb_valid_q         <= 1'b0;
        vr_busy_q[vb_rd_q] <= 1'b0;
      end else if (vr_valid_i && !vb_valid_q) begin
        vb_valid_q <= 1'b1;
        vb_rd_q    <= vr_rd_i;
      end
      if (vr_set_i && (vr_set_rd_i != 5'd0)) begin
        vr_busy_q[vr_set_rd_i] <= 1'b1;
      end
    end
  end

  // Read only with vb_valid_q, so not reset
  wire clk_vector;

  nk_clk_gate u_vector_gate (
      .clk_i(clk_i),
      .en_i (vr_valid_i && !vb_valid_q),
      .clk_o(clk_vector)
  );

  always @(posedge clk_vector) begin
    vb_data_q <= vr_data_i;
  end

  assign vr_ready_o = !vb_valid_q;
  assign vr_mask_o  = vr_busy_q;

  // ---------------------------------------------------------------- late write port
  wire [4:0] rsp_rd = lt_rd_q[drsp_id_i];

  assign late_we_o   = rsp_load ? (rsp_rd != 5'd0) : (vb_valid_q && (vb_rd_q != 5'd0));
  assign late_rd_o   = rsp_load ? rsp_rd : vb_rd_q;
  assign late_data_o = rsp_load ? rsp_value : vb_data_q;

  // ---------------------------------------------------------------- scoreboard view
  always @(*) begin
    busy_mask_o = {REGS{1'b0}};
    due_mask_o  = {REGS{1'b0}};
    now_mask_o  = {REGS{1'b0}};
    for (i_view = 0; i_view < LT_ENTRIES; i_view = i_view + 1) begin
      if (lt_valid_q[i_view]) begin
        busy_mask_o[lt_rd_q[i_view]] = 1'b1;
        if (lt_due_q[i_view]) begin
          due_mask_o[lt_rd_q[i_view]] = 1'b1;
        end
        if (lt_now_q[i_view]) begin
          now_mask_o[lt_rd_q[i_view]] = 1'b1;
        end
      end
    end
    busy_mask_o[0] = 1'b0;
    due_mask_o[0]  = 1'b0;
    now_mask_o[0]  = 1'b0;
  end

  // ---------------------------------------------------------------- status
  assign lt_empty_o   = lt_empty;
  assign st_zero_o    = st_zero;
  assign idle_o       = lt_empty && st_zero && !(pd_valid_q && pd_shown_q);
  // Only accepted stores count: a store still waiting here is younger than
  // every dispatched vector instruction, which may be what it waits for.
  assign st_pending_o = !st_zero;

endmodule
