// ============================================================================
// nk_axi_drr.v : deficit round robin over partitions, counted in beats
// ============================================================================

module nk_axi_drr (
    clk_i,
    rst_ni,
    weight_i,
    elig_i,
    backlog_i,
    long_i,
    fire_o,
    pick_o
);

  `include "nk_addr.vh"
  `include "nk_cfg.vh"

  localparam DEF_W = 10;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_PARTS*NK_WEIGHT_W-1:0] weight_i;
  input wire [NK_PARTS-1:0] elig_i;
  input wire [NK_PARTS-1:0] backlog_i;
  input wire [NK_PARTS-1:0] long_i;
  output reg fire_o;
  output reg [NK_PART_W-1:0] pick_o;

  reg signed [      DEF_W-1:0] def_q      [0:NK_PARTS-1];
  reg signed [      DEF_W-1:0] def_d      [0:NK_PARTS-1];
  reg signed [      DEF_W-1:0] def_weight [0:NK_PARTS-1];
  reg signed [      DEF_W-1:0] def_refill [0:NK_PARTS-1];
  reg        [   NK_PARTS-1:0] rich;
  reg        [   NK_PARTS-1:0] refill_pos;
  reg        [   NK_PARTS-1:0] cand;
  reg                          any_rich;
  reg                          refill;
  reg        [  NK_PART_W-1:0] ptr_q;
  reg        [  NK_PART_W-1:0] cand_part;
  wire       [NK_WEIGHT_W-1:0] weight     [0:NK_PARTS-1];

  genvar g;
  generate
    for (g = 0; g < NK_PARTS; g = g + 1) begin : g_weight
      assign weight[g] = weight_i[g*NK_WEIGHT_W+:NK_WEIGHT_W];
    end
  endgenerate

  // ---------------------------------------------------------------- pick
  // A partition may go while its counter is above zero. When no eligible
  // partition has credit left, every partition adds its weight, up to twice
  // its weight, in the cycle of the next grant.
  always @(*) begin : pick
    integer p;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      def_weight[p] = (weight[p] == {NK_WEIGHT_W{1'b0}}) ? 10'sd1 : $signed({2'b00, weight[p]});
      def_refill[p] = (def_q[p] > def_weight[p]) ? (def_weight[p] <<< 1) : def_q[p] + def_weight[p];
      rich[p] = def_q[p] > 10'sd0;
      refill_pos[p] = def_refill[p] > 10'sd0;
    end
    any_rich = |(elig_i & rich);
    refill   = !any_rich && (|elig_i);
    cand     = any_rich ? (elig_i & rich) : (elig_i & refill_pos);

    fire_o   = 1'b0;
    pick_o   = {NK_PART_W{1'b0}};
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      cand_part = ptr_q + p[NK_PART_W-1:0];
      if (!fire_o && cand[cand_part]) begin
        fire_o = 1'b1;
        pick_o = cand_part;
      end
    end

    for (p = 0; p < NK_PARTS; p = p + 1) begin
      def_d[p] = refill ? def_refill[p] : def_q[p];
      if (fire_o && pick_o == p[NK_PART_W-1:0]) begin
        def_d[p] = def_d[p] - (long_i[p] ? 10'sd2 : 10'sd1);
      end
      if (!backlog_i[p]) begin
        def_d[p] = 10'sd0;
      end
    end
  end

  // ---------------------------------------------------------------- state
  // The pointer stays with the partition granted while it has credit.
  always @(posedge clk_i or negedge rst_ni) begin : state_regs
    integer p;
    if (!rst_ni) begin
      ptr_q <= {NK_PART_W{1'b0}};
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        def_q[p] <= 10'sd0;
      end
    end else begin
      if (fire_o) begin
        ptr_q <= (def_d[pick_o] > 10'sd0) ? pick_o : pick_o + 1'b1;
      end
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        def_q[p] <= def_d[p];
      end
    end
  end

endmodule
