// ============================================================================
// nk_rtr.v : five-port mesh router
// ============================================================================

module nk_rtr (
    clk_i,
    rst_ni,
    rtr_x_i,
    rtr_y_i,
    rtr_in_valid_i,
    rtr_in_flit_i,
    rtr_in_credit_valid_o,
    rtr_in_credit_vc_o,
    rtr_out_valid_o,
    rtr_out_flit_o,
    rtr_out_credit_valid_i,
    rtr_out_credit_vc_i
);

  `include "nk_noc.vh"

  localparam PORTS = NK_RTR_PORTS;
  localparam IN_VCS = PORTS * NK_VCS;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_NODE_X_W-1:0] rtr_x_i;
  input wire [NK_NODE_Y_W-1:0] rtr_y_i;
  input wire [PORTS-1:0] rtr_in_valid_i;
  input wire [PORTS*NK_FLIT_W-1:0] rtr_in_flit_i;
  output wire [PORTS-1:0] rtr_in_credit_valid_o;
  output wire [PORTS*NK_VCID_W-1:0] rtr_in_credit_vc_o;
  output wire [PORTS-1:0] rtr_out_valid_o;
  output wire [PORTS*NK_FLIT_W-1:0] rtr_out_flit_o;
  input wire [PORTS-1:0] rtr_out_credit_valid_i;
  input wire [PORTS*NK_VCID_W-1:0] rtr_out_credit_vc_i;

  // ---------------------------------------------------------------- internal nets
  wire [         IN_VCS-1:0] rt_head_valid;
  wire [         IN_VCS-1:0] rt_head_first;
  wire [         IN_VCS-1:0] rt_head_last;
  wire [   IN_VCS*PORTS-1:0] rt_head_route;
  wire [         IN_VCS-1:0] rt_head_active;
  wire [IN_VCS*NK_AGE_W-1:0] rt_head_age;
  wire [   PORTS*NK_VCS-1:0] rt_credit_ok;
  wire [   PORTS*NK_VCS-1:0] rt_vc_free;
  wire [PORTS*NK_VCID_W-1:0] rt_rd_vc;
  wire [          PORTS-1:0] rt_pop;
  wire [         IN_VCS-1:0] rt_va_gnt;
  wire [   PORTS*NK_VCS-1:0] rt_va_set;
  wire [          PORTS-1:0] rt_move;
  wire [    PORTS*PORTS-1:0] rt_move_src;
  wire [PORTS*NK_VCID_W-1:0] rt_move_vc;
  wire [          PORTS-1:0] rt_move_last;
  wire [PORTS*NK_FLIT_W-1:0] rt_switch_flit;

  // ---------------------------------------------------------------- input ports
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_in
      nk_rtr_input u_input (
          .clk_i            (clk_i),
          .rst_ni           (rst_ni),
          .rtr_x_i          (rtr_x_i),
          .rtr_y_i          (rtr_y_i),
          .in_valid_i       (rtr_in_valid_i[p]),
          .in_flit_i        (rtr_in_flit_i[p*NK_FLIT_W+:NK_FLIT_W]),
          .in_credit_valid_o(rtr_in_credit_valid_o[p]),
          .in_credit_vc_o   (rtr_in_credit_vc_o[p*NK_VCID_W+:NK_VCID_W]),
          .head_valid_o     (rt_head_valid[p*NK_VCS+:NK_VCS]),
          .head_first_o     (rt_head_first[p*NK_VCS+:NK_VCS]),
          .head_last_o      (rt_head_last[p*NK_VCS+:NK_VCS]),
          .head_route_o     (rt_head_route[p*NK_VCS*PORTS+:NK_VCS*PORTS]),
          .head_active_o    (rt_head_active[p*NK_VCS+:NK_VCS]),
          .head_age_o       (rt_head_age[p*NK_VCS*NK_AGE_W+:NK_VCS*NK_AGE_W]),
          .rd_vc_i          (rt_rd_vc[p*NK_VCID_W+:NK_VCID_W]),
          .pop_i            (rt_pop[p]),
          .va_gnt_i         (rt_va_gnt[p*NK_VCS+:NK_VCS]),
          .switch_flit_o    (rt_switch_flit[p*NK_FLIT_W+:NK_FLIT_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- allocators
  nk_rtr_alloc u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (rt_head_valid),
      .head_first_i (rt_head_first),
      .head_last_i  (rt_head_last),
      .head_route_i (rt_head_route),
      .head_active_i(rt_head_active),
      .head_age_i   (rt_head_age),
      .credit_ok_i  (rt_credit_ok),
      .vc_free_i    (rt_vc_free),
      .rd_vc_o      (rt_rd_vc),
      .pop_o        (rt_pop),
      .va_gnt_o     (rt_va_gnt),
      .va_set_o     (rt_va_set),
      .move_o       (rt_move),
      .move_src_o   (rt_move_src),
      .move_vc_o    (rt_move_vc),
      .move_last_o  (rt_move_last)
  );

  // ---------------------------------------------------------------- output ports
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_out
      nk_rtr_out u_out (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .credit_valid_i(rtr_out_credit_valid_i[p]),
          .credit_vc_i   (rtr_out_credit_vc_i[p*NK_VCID_W+:NK_VCID_W]),
          .credit_ok_o   (rt_credit_ok[p*NK_VCS+:NK_VCS]),
          .vc_free_o     (rt_vc_free[p*NK_VCS+:NK_VCS]),
          .va_set_i      (rt_va_set[p*NK_VCS+:NK_VCS]),
          .move_i        (rt_move[p]),
          .move_src_i    (rt_move_src[p*PORTS+:PORTS]),
          .move_vc_i     (rt_move_vc[p*NK_VCID_W+:NK_VCID_W]),
          .move_last_i   (rt_move_last[p]),
          .switch_flit_i (rt_switch_flit),
          .out_valid_o   (rtr_out_valid_o[p]),
          .out_flit_o    (rtr_out_flit_o[p*NK_FLIT_W+:NK_FLIT_W])
      );
    end
  endgenerate

endmodule
