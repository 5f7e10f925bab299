// ============================================================================
// nk_rtr_out_chk.sv : router output credit counter assertions
// ============================================================================

module nk_rtr_out_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       credit_valid_i,
    input logic [1:0] credit_vc_i,
    input logic [3:0] credit_ok_o,
    input logic [3:0] vc_free_o,
    input logic [3:0] va_set_i,
    input logic       move_i,
    input logic [1:0] move_vc_i
);

  localparam int VCS = 4;
  localparam int DEPTH = 4;

  for (genvar v = 0; v < VCS; v++) begin : g_vc
    wire credit_in = credit_valid_i && credit_vc_i == v;
    wire credit_out = move_i && move_vc_i == v;
    int  credits;

    // Reference count of the credits of output VC v, kept from the ports
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) credits <= DEPTH;
      else credits <= credits + int'(credit_in) - int'(credit_out);
    end

    a_credit_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credits <= DEPTH);
    a_credit_min :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credits >= 0);
    a_credit_ok :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_ok_o[v] == (credits > 0 || credit_in));
    a_send_with_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) credit_out |-> credit_ok_o[v]);
    a_va_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      va_set_i[v] |-> vc_free_o[v] && credit_ok_o[v]);

    // Only the packet that holds the VC sends on it, so its credit stays.
    logic held_credit_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) held_credit_q <= 1'b0;
      else held_credit_q <= !vc_free_o[v] && credit_ok_o[v] && !credit_out;
    end

    a_held_credit_stays :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_credit_q |-> credit_ok_o[v]);

    c_credit_bypass :
    cover property (@(posedge clk_i) disable iff (!rst_ni) credit_out && credits == 0 && credit_in);
  end

endmodule
