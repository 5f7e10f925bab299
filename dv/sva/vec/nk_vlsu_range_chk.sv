// ============================================================================
// nk_vlsu_range_chk.sv : vector ranges cover every pending access
// ============================================================================

module nk_vlsu_range_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ck_take,
    input logic        ck_store_i,
    input logic [ 2:0] ck_mode_i,
    input logic [ 1:0] ck_eew_i,
    input logic [63:0] ck_base_i,
    input logic [ 8:0] ck_vstart_i,
    input logic [ 9:0] ck_evl_i,
    input logic        vm_ld_pending_o,
    input logic        vm_st_pending_o,
    input logic [39:0] vm_ld_lo_o,
    input logic [39:0] vm_ld_hi_o,
    input logic [39:0] vm_st_lo_o,
    input logic [39:0] vm_st_hi_o
);

  localparam logic [2:0] MODE_STRIDE = 3'd3;
  localparam logic [2:0] MODE_INDEX = 3'd4;
  localparam logic [65:0] SPACE_TOP = 66'h00_0000_00FF_FFFF_FFFF;

  // ---------------------------------------------------------------- access range
  // Bytes from vstart to the end, masked-off elements included, in 66 bits.
  // A strided or indexed store, and a range that reaches past 2^40, count
  // as the whole space. An access with no element from vstart on is left
  // out. Strided and indexed loads join the load range with the elements
  // they accessed, which this checker does not see, so it leaves them out.
  wire         empty = {1'b0, ck_vstart_i} >= ck_evl_i;
  wire  [65:0] new_lo = {2'b00, ck_base_i} + ({57'd0, ck_vstart_i} << ck_eew_i);
  wire  [65:0] new_hi = {2'b00, ck_base_i} + ({56'd0, ck_evl_i} << ck_eew_i) - 66'd1;
  wire         elements = (ck_mode_i == MODE_STRIDE) || (ck_mode_i == MODE_INDEX);
  wire         whole = (ck_store_i && elements) || (new_hi > SPACE_TOP);
  wire  [65:0] join_lo = whole ? 66'd0 : new_lo;
  wire  [65:0] join_hi = whole ? SPACE_TOP : new_hi;

  // ---------------------------------------------------------------- start
  // The cluster testbench starts with rst_ni high and every register at a
  // random value, so the checks begin two cycles after the first reset.
  logic [ 1:0] settled_q = 2'd0;
  wire         armed = settled_q == 2'd3;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 2'd1;
    end else if (settled_q != 2'd0 && !armed) begin
      settled_q <= settled_q + 2'd1;
    end
  end

  // ---------------------------------------------------------------- unions since pending fell
  // A store counts from the cycle after it is taken. A unit-stride load
  // counts a cycle later, as the interface gives it, because its check
  // result, and so any younger scalar load, comes no earlier.
  logic        st_any_q;
  logic [65:0] st_lo_q;
  logic [65:0] st_hi_q;
  logic        ld_new_q;
  logic [65:0] ld_new_lo_q;
  logic [65:0] ld_new_hi_q;
  logic        ld_any_q;
  logic [65:0] ld_lo_q;
  logic [65:0] ld_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_any_q <= 1'b0;
      ld_new_q <= 1'b0;
      ld_any_q <= 1'b0;
    end else begin
      if (ck_take && ck_store_i && !empty) begin
        st_any_q <= 1'b1;
        st_lo_q  <= (st_any_q && vm_st_pending_o && st_lo_q < join_lo) ? st_lo_q : join_lo;
        st_hi_q  <= (st_any_q && vm_st_pending_o && st_hi_q > join_hi) ? st_hi_q : join_hi;
      end else if (!vm_st_pending_o) begin
        st_any_q <= 1'b0;
      end
      ld_new_q    <= ck_take && !ck_store_i && !elements && !empty;
      ld_new_lo_q <= join_lo;
      ld_new_hi_q <= join_hi;
      if (ld_new_q) begin
        ld_any_q <= 1'b1;
        ld_lo_q  <= (ld_any_q && vm_ld_pending_o && ld_lo_q < ld_new_lo_q) ? ld_lo_q : ld_new_lo_q;
        ld_hi_q  <= (ld_any_q && vm_ld_pending_o && ld_hi_q > ld_new_hi_q) ? ld_hi_q : ld_new_hi_q;
      end else if (!vm_ld_pending_o) begin
        ld_any_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- ranges given to the core
  // The core holds a scalar load whose span meets a given range
  // (nk_core_lsu_chk), so a range that covers every pending access keeps
  // such a load behind all of them.
  wire st_covered = {26'd0, vm_st_lo_o} <= st_lo_q && {26'd0, vm_st_hi_o} >= st_hi_q;
  wire ld_covered = {26'd0, vm_ld_lo_o} <= ld_lo_q && {26'd0, vm_ld_hi_o} >= ld_hi_q;

  a_store_range_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
      st_any_q && vm_st_pending_o |-> st_covered)
  else
    $error(
        "vector store range %h to %h misses pending bytes %h to %h",
        vm_st_lo_o,
        vm_st_hi_o,
        st_lo_q,
        st_hi_q
    );

  a_load_range_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !armed)
      ld_any_q && vm_ld_pending_o |-> ld_covered)
  else
    $error(
        "vector load range %h to %h misses pending bytes %h to %h",
        vm_ld_lo_o,
        vm_ld_hi_o,
        ld_lo_q,
        ld_hi_q
    );

endmodule

bind nk_vlsu_queue nk_vlsu_range_chk u_nk_vlsu_range_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ck_take        (ck_take),
    .ck_store_i     (ck_store_i),
    .ck_mode_i      (ck_mode_i),
    .ck_eew_i       (ck_eew_i),
    .ck_base_i      (ck_base_i),
    .ck_vstart_i    (ck_vstart_i),
    .ck_evl_i       (ck_evl_i),
    .vm_ld_pending_o(vm_ld_pending_o),
    .vm_st_pending_o(vm_st_pending_o),
    .vm_ld_lo_o     (vm_ld_lo_o),
    .vm_ld_hi_o     (vm_ld_hi_o),
    .vm_st_lo_o     (vm_st_lo_o),
    .vm_st_hi_o     (vm_st_hi_o)
);
