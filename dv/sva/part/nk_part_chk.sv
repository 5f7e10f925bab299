// ============================================================================
// nk_part_chk.sv : invariants of partition control
// ============================================================================

module nk_part_chk #(
    parameter int FLIT_W = 143,
    parameter int CFG_W  = 2250,
    parameter int TILES  = 16,
    parameter int REPS   = 17,
    parameter int DEPTH  = 4
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              in_flit_valid,
    input logic [FLIT_W-1:0] in_flit,
    input logic              in_credit_valid,
    input logic [       1:0] in_credit_vc,
    input logic              out_flit_valid,
    input logic [FLIT_W-1:0] out_flit,
    input logic              out_credit_valid,
    input logic [       1:0] out_credit_vc,
    input logic [ CFG_W-1:0] cfg,
    input logic              commit_busy,
    input logic [ TILES-1:0] hold,
    input logic [ TILES-1:0] held,
    input logic [ TILES-1:0] icache_inv,
    input logic              lhm_hold,
    input logic              lhm_held,
    input logic              copy,
    input logic [  REPS-1:0] err_valid,
    input logic [  REPS-1:0] err_ready,
    input logic [       3:0] log_count,
    input logic              lhm_valid,
    input logic              lhm_ready,
    input logic [      52:0] lhm_payload
);

  localparam int VNET = 130;
  localparam int VC = 131;

  // ---------------------------------------------------------------- configuration bus
  cfg_in_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(cfg) |-> commit_busy);
  copy_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    copy |-> ((held | ~hold) == '1) && (lhm_held || !lhm_hold));
  inv_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (icache_inv & ~hold) == '0);

  // ---------------------------------------------------------------- error reports
  ready_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(err_ready));
  ready_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (err_ready & ~err_valid) == '0);
  log_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_count <= 4'd8);

  // ---------------------------------------------------------------- register bus to nk_lhm
  lhm_hold_bus :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lhm_valid && !lhm_ready |=> lhm_valid && $stable(
      lhm_payload
  ));

  // ---------------------------------------------------------------- links
  int occupancy[4];
  int credits  [4];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      occupancy = '{0, 0, 0, 0};
      credits   = '{DEPTH, DEPTH, DEPTH, DEPTH};
    end else begin
      if (in_flit_valid) begin
        occupancy[{in_flit[VNET], in_flit[VC]}]++;
        in_overflow :
        assert (occupancy[{in_flit[VNET], in_flit[VC]}] <= DEPTH)
        else $error("ejection buffer overflow");
      end
      if (in_credit_valid) begin
        occupancy[in_credit_vc]--;
        in_underflow :
        assert (occupancy[in_credit_vc] >= 0)
        else $error("credit without a flit");
      end
      if (out_flit_valid) begin
        credits[{out_flit[VNET], out_flit[VC]}]--;
        credit_spent :
        assert (credits[{out_flit[VNET], out_flit[VC]}] >= 0)
        else $error("flit sent without a credit");
      end
      if (out_credit_valid) begin
        credits[out_credit_vc]++;
        credit_bound :
        assert (credits[out_credit_vc] <= DEPTH)
        else $error("credit counter past %0d", DEPTH);
      end
    end
  end

endmodule
