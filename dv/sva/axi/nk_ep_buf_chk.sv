// ============================================================================
// nk_ep_buf_chk.sv : ejection buffer and credit checks of an edge node
// ============================================================================

module nk_ep_buf_chk #(
    parameter int FLIT_W = 143,
    parameter int DEPTH  = 4,
    parameter bit KEEP   = 1'b0
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              in_flit_valid,
    input logic [FLIT_W-1:0] in_flit,
    input logic              in_credit_valid,
    input logic [       1:0] in_credit_vc,
    input logic [       5:0] count,
    input logic [       1:0] pop,
    input logic [ 2*130-1:0] head
);

  localparam int VNET = 130;
  localparam int VC = 131;

  // ---------------------------------------------------------------- buffers of the kept network
  // A reference copy of each buffer, checked against the outputs.
  logic [129:0] model[2][$];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      model[0].delete();
      model[1].delete();
    end else begin
      for (int v = 0; v < 2; v++) begin
        ej_count :
        assert (int'(count[v*3+:3]) == model[v].size())
        else $error("VC %0d holds %0d flits, count says %0d", v, model[v].size(), count[v*3+:3]);
        if (model[v].size() != 0) begin
          ej_head : assert (head[v*130+:130] == model[v][0]);
        end
        if (pop[v]) begin
          ej_underflow :
          assert (model[v].size() > 0)
          else $error("pop of empty ejection buffer %0d", v);
          if (model[v].size() != 0) void'(model[v].pop_front());
        end
        if (in_flit_valid && (in_flit[VNET] == KEEP) && in_flit[VC] == v) begin
          model[v].push_back(in_flit[129:0]);
        end
        ej_overflow :
        assert (model[v].size() <= DEPTH)
        else $error("ejection buffer %0d overflow", v);
      end
    end
  end

  // ---------------------------------------------------------------- inbound credits
  // Every flit of either vnet gets its credit back once, and never before
  // it arrived.
  int held[4];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      held = '{0, 0, 0, 0};
    end else begin
      if (in_flit_valid) begin
        held[{in_flit[VNET], in_flit[VC]}]++;
        credit_overrun :
        assert (held[{in_flit[VNET], in_flit[VC]}] <= DEPTH)
        else $error("flit beyond the credits of VC %0d", {in_flit[VNET], in_flit[VC]});
      end
      if (in_credit_valid) begin
        held[in_credit_vc]--;
        credit_early :
        assert (held[in_credit_vc] >= 0)
        else $error("credit without a flit on VC %0d", in_credit_vc);
      end
    end
  end

endmodule
