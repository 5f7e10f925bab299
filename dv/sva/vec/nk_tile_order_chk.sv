// ============================================================================
// nk_tile_order_chk.sv : scalar loads against pending vector ranges
// ============================================================================

module nk_tile_order_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        ck_valid,
    input logic        ck_ready,
    input logic        ck_store,
    input logic [ 2:0] ck_mode,
    input logic [ 1:0] ck_eew,
    input logic [63:0] ck_base,
    input logic [ 8:0] ck_vstart,
    input logic [ 9:0] ck_evl,
    input logic        vm_ld_pending,
    input logic        vm_st_pending,
    input logic        dreq_valid,
    input logic        dreq_ready,
    input logic [ 3:0] dreq_op,
    input logic [ 2:0] dreq_size,
    input logic [39:0] dreq_addr
);

  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [2:0] MODE_STRIDE = 3'd3;
  localparam logic [2:0] MODE_INDEX = 3'd4;
  localparam logic [65:0] SPACE_TOP = 66'h00_0000_00FF_FFFF_FFFF;

  // ---------------------------------------------------------------- access range
  // Bytes from vstart to the end, masked-off elements included, in 66 bits.
  // A strided or indexed store, and a range that reaches past 2^40, count
  // as the whole space. Strided and indexed loads join the design's range
  // with the elements they accessed, which this checker does not see, so it
  // leaves them out.
  wire        take = ck_valid && ck_ready;
  wire        empty = {1'b0, ck_vstart} >= ck_evl;
  wire [65:0] new_lo = {2'b00, ck_base} + ({57'd0, ck_vstart} << ck_eew);
  wire [65:0] new_hi = {2'b00, ck_base} + ({56'd0, ck_evl} << ck_eew) - 66'd1;
  wire        elements = (ck_mode == MODE_STRIDE) || (ck_mode == MODE_INDEX);
  wire        whole = (ck_store && elements) || (new_hi > SPACE_TOP);

  // ---------------------------------------------------------------- unions since pending fell
  logic        st_any_q;
  logic [65:0] st_lo_q;
  logic [65:0] st_hi_q;
  logic        ld_any_q;
  logic [65:0] ld_lo_q;
  logic [65:0] ld_hi_q;

  wire         st_join = take && ck_store && !empty;
  wire         ld_join = take && !ck_store && !elements && !empty;
  wire  [65:0] join_lo = whole ? 66'd0 : new_lo;
  wire  [65:0] join_hi = whole ? SPACE_TOP : new_hi;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_any_q <= 1'b0;
      ld_any_q <= 1'b0;
    end else begin
      if (st_join) begin
        st_any_q <= 1'b1;
        st_lo_q  <= (st_any_q && vm_st_pending && st_lo_q < join_lo) ? st_lo_q : join_lo;
        st_hi_q  <= (st_any_q && vm_st_pending && st_hi_q > join_hi) ? st_hi_q : join_hi;
      end else if (!vm_st_pending) begin
        st_any_q <= 1'b0;
      end
      if (ld_join) begin
        ld_any_q <= 1'b1;
        ld_lo_q  <= (ld_any_q && vm_ld_pending && ld_lo_q < join_lo) ? ld_lo_q : join_lo;
        ld_hi_q  <= (ld_any_q && vm_ld_pending && ld_hi_q > join_hi) ? ld_hi_q : join_hi;
      end else if (!vm_ld_pending) begin
        ld_any_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- scalar loads
  wire        load = dreq_valid && dreq_ready && (dreq_op == OP_READ);
  wire [65:0] load_lo = {26'd0, dreq_addr};
  wire [65:0] load_hi = load_lo + (66'd1 << dreq_size) - 66'd1;
  wire        meets_store = st_any_q && vm_st_pending && load_lo <= st_hi_q && load_hi >= st_lo_q;
  wire        meets_load = ld_any_q && vm_ld_pending && load_lo <= ld_hi_q && load_hi >= ld_lo_q;

  a_load_past_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !meets_store)
  else
    $error(
        "scalar load at %h size %0d sent across pending vector stores %h to %h",
        dreq_addr,
        dreq_size,
        st_lo_q,
        st_hi_q
    );

  a_load_past_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> !meets_load)
  else
    $error(
        "scalar load at %h size %0d sent across pending vector loads %h to %h",
        dreq_addr,
        dreq_size,
        ld_lo_q,
        ld_hi_q
    );

  c_load_beside_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load && st_any_q && vm_st_pending);

endmodule

bind nk_tile nk_tile_order_chk u_order_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ck_valid     (ck_valid),
    .ck_ready     (ck_ready),
    .ck_store     (ck_store),
    .ck_mode      (ck_mode),
    .ck_eew       (ck_eew),
    .ck_base      (ck_base),
    .ck_vstart    (ck_vstart),
    .ck_evl       (ck_evl),
    .vm_ld_pending(vm_ld_pending),
    .vm_st_pending(vm_st_pending),
    .dreq_valid   (dreq_valid),
    .dreq_ready   (dreq_ready),
    .dreq_op      (dreq_op),
    .dreq_size    (dreq_size),
    .dreq_addr    (dreq_addr)
);
