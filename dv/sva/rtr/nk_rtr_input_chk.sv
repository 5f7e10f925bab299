// ============================================================================
// nk_rtr_input_chk.sv : router input buffer assertions
// ============================================================================

module nk_rtr_input_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       in_valid_i,
    input logic       in_write,
    input logic [1:0] in_vc,
    input logic [3:0] head_valid_o,
    input logic [1:0] rd_vc_i,
    input logic       pop_i,
    input logic [3:0] va_gnt_i,
    input logic [3:0] head_active_o,
    input logic [3:0] head_last_o,
    input logic [23:0] head_age_o
);

  localparam int VCS = 4;
  localparam int DEPTH = 4;
  localparam logic [5:0] AGE_MAX = '1;

  a_pop_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o[rd_vc_i]);
  a_no_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> in_write)
  else $error("flit arrived on a full VC");

  for (genvar v = 0; v < VCS; v++) begin : g_vc
    wire push = in_write && in_vc == v;
    wire pop = pop_i && rd_vc_i == v;
    int  fill;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) fill <= 0;
      else fill <= fill + int'(push) - int'(pop);
    end

    a_fill_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) fill <= DEPTH);
    a_no_underflow :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> fill > 0);
    a_head_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o[v] == (fill > 0));
    a_va_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) va_gnt_i[v] |-> !head_active_o[v]);

    // ---------------------------------------------------------------- age
    // The flit at the front ages by one in every cycle it waits, saturating,
    // and the next flit of an open packet takes over the age of the flit
    // that left.
    wire  [5:0] age = head_age_o[v*6+:6];
    logic       waited_q;
    logic [5:0] waited_age_q;
    logic       await_q;
    logic [5:0] left_age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q     <= 1'b0;
        waited_age_q <= '0;
        await_q      <= 1'b0;
        left_age_q   <= '0;
      end else begin
        waited_q     <= head_valid_o[v] && !pop;
        waited_age_q <= age;
        if (pop && !head_last_o[v]) begin
          await_q    <= 1'b1;
          left_age_q <= age;
        end else if (pop || head_valid_o[v]) begin
          await_q <= 1'b0;
        end
      end
    end

    a_age_grows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      waited_q |-> age == ((waited_age_q == AGE_MAX) ? AGE_MAX : waited_age_q + 6'd1));
    a_age_runs_on :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      await_q && head_valid_o[v] |-> age == left_age_q);

    c_vc_then_switch :
    cover property (@(posedge clk_i) disable iff (!rst_ni) va_gnt_i[v] && !pop);
    c_vc_and_switch :
    cover property (@(posedge clk_i) disable iff (!rst_ni) va_gnt_i[v] && pop);
  end

endmodule
