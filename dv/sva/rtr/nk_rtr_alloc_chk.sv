// ============================================================================
// nk_rtr_alloc_chk.sv : router allocator wait bounds
// ============================================================================

module nk_rtr_alloc_chk #(
    parameter int SA_BOUND = 656,
    parameter int VA_BOUND = 68,
    parameter int RUN_BOUND = 11
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [ 19:0] head_valid_i,
    input logic [ 19:0] head_first_i,
    input logic [ 99:0] head_route_i,
    input logic [ 19:0] head_active_i,
    input logic [119:0] head_age_i,
    input logic [ 19:0] credit_ok_i,
    input logic [ 19:0] vc_free_i,
    input logic [  9:0] rd_vc_o,
    input logic [  4:0] pop_o,
    input logic [  4:0] pick_valid,
    input logic [ 19:0] va_gnt_o
);

  localparam int PORTS = 5;
  localparam int VCS = 4;

  for (genvar iv = 0; iv < PORTS * VCS; iv++) begin : g_vc
    localparam int IN = iv / VCS;
    localparam int VC = iv % VCS;
    wire [PORTS-1:0] route = head_route_i[iv*PORTS+:PORTS];
    wire             popped = pop_o[IN] && rd_vc_o[IN*2+:2] == VC[1:0];
    wire             allocated = head_valid_i[iv] && head_active_i[iv];
    wire             head = head_valid_i[iv] && !head_active_i[iv] && head_first_i[iv];
    logic            credit;
    logic            free;
    int              sa_wait;
    int              va_wait;
    int              run;

    always_comb begin
      credit = 1'b0;
      free   = 1'b0;
      for (int o = 0; o < PORTS; o++) begin
        if (route[o]) begin
          credit = credit_ok_i[o*VCS+VC];
          free   = vc_free_i[o*VCS+VC];
        end
      end
    end

    // ---------------------------------------------------------------- switch allocation
    // Cycles with a credit that an allocated flit waits for the switch
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) sa_wait <= 0;
      else if (!allocated || popped) sa_wait <= 0;
      else if (credit) sa_wait <= sa_wait + 1;
    end

    a_switch_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sa_wait < SA_BOUND)
    else $error("input VC %0d waited %0d cycles for the switch with a credit", iv, sa_wait);

    // ---------------------------------------------------------------- picked run
    // Cycles in a row that a saturated allocated flit with a credit is its
    // input's pick and does not move
    wire picked = pick_valid[IN] && rd_vc_o[IN*2+:2] == VC[1:0];
    wire run_cycle = allocated && credit && picked && !popped && head_age_i[iv*6+:6] == 6'd63;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) run <= 0;
      else run <= run_cycle ? run + 1 : 0;
    end

    a_picked_run :
    assert property (@(posedge clk_i) disable iff (!rst_ni) run_cycle |-> run < RUN_BOUND)
    else $error("input VC %0d was picked %0d cycles in a row without moving", iv, run + 1);

    // ---------------------------------------------------------------- VC allocation
    // Cycles that a head flit finds its output VC free with a credit and is
    // not granted it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) va_wait <= 0;
      else if (!head || va_gnt_o[iv]) va_wait <= 0;
      else if (free && credit) va_wait <= va_wait + 1;
    end

    a_vc_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni) va_wait < VA_BOUND)
    else $error("input VC %0d lost its output VC %0d times", iv, va_wait);
  end

endmodule
