// ============================================================================
// nk_rtr_alloc.v : router VC and switch allocators
// ============================================================================

module nk_rtr_alloc (
    clk_i,
    rst_ni,
    head_valid_i,
    head_first_i,
    head_last_i,
    head_route_i,
    head_active_i,
    head_age_i,
    credit_ok_i,
    vc_free_i,
    rd_vc_o,
    pop_o,
    va_gnt_o,
    va_set_o,
    move_o,
    move_src_o,
    move_vc_o,
    move_last_o
);

  `include "nk_noc.vh"

  localparam PORTS = NK_RTR_PORTS;
  localparam IN_VCS = PORTS * NK_VCS;

  input wire clk_i;
  input wire rst_ni;
  input wire [IN_VCS-1:0] head_valid_i;
  input wire [IN_VCS-1:0] head_first_i;
  input wire [IN_VCS-1:0] head_last_i;
  input wire [IN_VCS*PORTS-1:0] head_route_i;
  input wire [IN_VCS-1:0] head_active_i;
  input wire [IN_VCS*NK_AGE_W-1:0] head_age_i;
  input wire [PORTS*NK_VCS-1:0] credit_ok_i;
  input wire [PORTS*NK_VCS-1:0] vc_free_i;
  output wire [PORTS*NK_VCID_W-1:0] rd_vc_o;
  output wire [PORTS-1:0] pop_o;
  output wire [IN_VCS-1:0] va_gnt_o;
  output wire [PORTS*NK_VCS-1:0] va_set_o;
  output wire [PORTS-1:0] move_o;
  output wire [PORTS*PORTS-1:0] move_src_o;
  output wire [PORTS*NK_VCID_W-1:0] move_vc_o;
  output wire [PORTS-1:0] move_last_o;

  // ---------------------------------------------------------------- requests
  // Every input VC names exactly one output VC, the same {vnet, vc} on its
  // route, so the input stage of the VC allocator is the route itself.
  wire [IN_VCS-1:0] va_req;
  wire [IN_VCS-1:0] sa_req;

  genvar i;
  genvar v;
  genvar o;
  generate
    for (i = 0; i < PORTS; i = i + 1) begin : g_req
      for (v = 0; v < NK_VCS; v = v + 1) begin : g_vc
        localparam IV = i * NK_VCS + v;
        wire [PORTS-1:0] route = head_route_i[IV*PORTS+:PORTS];
        wire [PORTS-1:0] out_credit;
        wire [PORTS-1:0] out_free;

        for (o = 0; o < PORTS; o = o + 1) begin : g_out
          assign out_credit[o] = credit_ok_i[o*NK_VCS+v];
          assign out_free[o]   = vc_free_i[o*NK_VCS+v];
        end


        assign va_req[IV] = head_valid_i[IV] && !head_active_i[IV] && head_first_i[IV] &&
                            (|(route & out_free)) && (|(route & out_credit));
        assign sa_req[IV] = (head_valid_i[IV] && head_active_i[IV] && (|(route & out_credit))) ||
                            va_req[IV];
      end
    end
  endgenerate

  // ---------------------------------------------------------------- VC allocation
  // One arbiter per output VC among the five inputs holding a head for it.
  // The five outputs of one {vnet, vc} see the same heads, so their age
  // comparisons are made once.
  wire [PORTS*NK_VCS*PORTS-1:0] va_grant;
  wire [NK_VCS*PORTS*PORTS-1:0] va_older;

  generate
    for (v = 0; v < NK_VCS; v = v + 1) begin : g_va_age
      wire [PORTS*NK_AGE_W-1:0] age;

      for (i = 0; i < PORTS; i = i + 1) begin : g_in
        assign age[i*NK_AGE_W+:NK_AGE_W] = head_age_i[(i*NK_VCS+v)*NK_AGE_W+:NK_AGE_W];
      end

      nk_rtr_age #(
          .N(PORTS)
      ) u_age (
          .age_i  (age),
          .older_o(va_older[v*PORTS*PORTS+:PORTS*PORTS])
      );
    end

    for (o = 0; o < PORTS; o = o + 1) begin : g_va_out
      for (v = 0; v < NK_VCS; v = v + 1) begin : g_va_vc
        wire [PORTS-1:0] req;
        wire [PORTS-1:0] gnt;

        for (i = 0; i < PORTS; i = i + 1) begin : g_in
          localparam IV = i * NK_VCS + v;
          assign req[i] = va_req[IV] && head_route_i[IV*PORTS+o];
        end

        nk_rtr_arb #(
            .N(PORTS)
        ) u_arb (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .req_i   (req),
            .older_i (va_older[v*PORTS*PORTS+:PORTS*PORTS]),
            .update_i(|gnt),
            .gnt_o   (gnt)
        );

        assign va_grant[(o*NK_VCS+v)*PORTS+:PORTS] = gnt;
        assign va_set_o[o*NK_VCS+v] = |gnt;
      end
    end

    for (i = 0; i < PORTS; i = i + 1) begin : g_va_in
      for (v = 0; v < NK_VCS; v = v + 1) begin : g_vc
        wire [PORTS-1:0] won;
        for (o = 0; o < PORTS; o = o + 1) begin : g_out
          assign won[o] = va_grant[(o*NK_VCS+v)*PORTS+i];
        end
        assign va_gnt_o[i*NK_VCS+v] = |won;
      end
    end
  endgenerate

  // ---------------------------------------------------------------- switch allocation, inputs
  wire [          PORTS-1:0] pick_valid;
  wire [PORTS*NK_VCID_W-1:0] pick_vc;
  wire [    PORTS*PORTS-1:0] pick_route;
  wire [ PORTS*NK_AGE_W-1:0] pick_age;
  wire [          PORTS-1:0] pick_last;
  wire [          PORTS-1:0] in_granted;
  wire [          PORTS-1:0] in_move;

  generate
    for (i = 0; i < PORTS; i = i + 1) begin : g_sa_in
      wire    [       NK_VCS-1:0] gnt;
      reg     [    NK_VCID_W-1:0] vc_sel;
      reg     [        PORTS-1:0] route_sel;
      reg     [     NK_AGE_W-1:0] age_sel;
      reg                         spec_sel;
      reg                         va_sel;
      reg                         last_sel;
      wire    [NK_VCS*NK_VCS-1:0] older;
      integer                     k;

      nk_rtr_age #(
          .N(NK_VCS)
      ) u_age (
          .age_i  (head_age_i[i*NK_VCS*NK_AGE_W+:NK_VCS*NK_AGE_W]),
          .older_o(older)
      );

      nk_rtr_arb #(
          .N(NK_VCS)
      ) u_arb (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .req_i   (sa_req[i*NK_VCS+:NK_VCS]),
          .older_i (older),
          .update_i(in_move[i]),
          .gnt_o   (gnt)
      );

      always @(*) begin
        vc_sel    = {NK_VCID_W{1'b0}};
        route_sel = {PORTS{1'b0}};
        age_sel   = {NK_AGE_W{1'b0}};
        spec_sel  = 1'b0;
        va_sel    = 1'b0;
        last_sel  = 1'b0;
        for (k = 0; k < NK_VCS; k = k + 1) begin
          if (gnt[k]) begin
            vc_sel    = k[NK_VCID_W-1:0];
            route_sel = head_route_i[(i*NK_VCS+k)*PORTS+:PORTS];
            age_sel   = head_age_i[(i*NK_VCS+k)*NK_AGE_W+:NK_AGE_W];
            spec_sel  = !head_active_i[i*NK_VCS+k];
            va_sel    = va_gnt_o[i*NK_VCS+k];
            last_sel  = head_last_i[i*NK_VCS+k];
          end
        end
      end

      assign pick_valid[i] = |gnt;
      assign pick_vc[i*NK_VCID_W+:NK_VCID_W] = vc_sel;
      assign pick_route[i*PORTS+:PORTS] = route_sel;
      assign pick_age[i*NK_AGE_W+:NK_AGE_W] = age_sel;
      assign pick_last[i] = last_sel;

      // A speculative grant counts only with the VC grant of the same cycle.
      assign in_move[i] = in_granted[i] && (!spec_sel || va_sel);
    end
  endgenerate

  assign rd_vc_o = pick_vc;
  assign pop_o   = in_move;

  // ---------------------------------------------------------------- switch allocation, outputs
  // Every output compares the same five picks, so once for all of them.
  wire [PORTS*PORTS-1:0] sa_grant;
  wire [PORTS*PORTS-1:0] sa_older;

  nk_rtr_age #(
      .N(PORTS)
  ) u_sa_age (
      .age_i  (pick_age),
      .older_o(sa_older)
  );

  generate
    for (o = 0; o < PORTS; o = o + 1) begin : g_sa_out
      wire    [    PORTS-1:0] req;
      wire    [    PORTS-1:0] gnt;
      wire    [    PORTS-1:0] moved;
      reg     [NK_VCID_W-1:0] vc_sel;
      reg                     last_sel;
      integer                 k;

      for (i = 0; i < PORTS; i = i + 1) begin : g_in
        assign req[i] = pick_valid[i] && pick_route[i*PORTS+o];
      end

      nk_rtr_arb #(
          .N(PORTS)
      ) u_arb (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .req_i   (req),
          .older_i (sa_older),
          .update_i(move_o[o]),
          .gnt_o   (gnt)
      );

      assign sa_grant[o*PORTS+:PORTS] = gnt;
      assign moved = gnt & in_move;

      always @(*) begin
        vc_sel   = {NK_VCID_W{1'b0}};
        last_sel = 1'b0;
        for (k = 0; k < PORTS; k = k + 1) begin
          if (gnt[k]) begin
            vc_sel   = pick_vc[k*NK_VCID_W+:NK_VCID_W];
            last_sel = pick_last[k];
          end
        end
      end

      assign move_o[o] = |moved;
      assign move_src_o[o*PORTS+:PORTS] = moved;
      assign move_vc_o[o*NK_VCID_W+:NK_VCID_W] = vc_sel;
      assign move_last_o[o] = last_sel;
    end

    for (i = 0; i < PORTS; i = i + 1) begin : g_granted
      wire [PORTS-1:0] by_out;
      for (o = 0; o < PORTS; o = o + 1) begin : g_out
        assign by_out[o] = sa_grant[o*PORTS+i];
      end
      assign in_granted[i] = |by_out;
    end
  endgenerate

endmodule
