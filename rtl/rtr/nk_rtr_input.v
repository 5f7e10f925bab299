// ============================================================================
// nk_rtr_input.v : router input port, VC buffers and route
// ============================================================================

module nk_rtr_input (
    clk_i,
    rst_ni,
    rtr_x_i,
    rtr_y_i,
    in_valid_i,
    in_flit_i,
    in_credit_valid_o,
    in_credit_vc_o,
    head_valid_o,
    head_first_o,
    head_last_o,
    head_route_o,
    head_active_o,
    head_age_o,
    rd_vc_i,
    pop_i,
    va_gnt_i,
    switch_flit_o
);

  `include "nk_noc.vh"

  localparam SLOT_W = 2;
  localparam SLOTS = NK_VCS * NK_VC_DEPTH;
  localparam ADDR_W = NK_VCID_W + SLOT_W;
  localparam DST_W = NK_NODE_X_W + NK_NODE_Y_W;

  localparam [NK_CREDIT_W-1:0] COUNT_FULL = NK_VC_DEPTH;
  localparam [NK_AGE_W-1:0] AGE_MAX = {NK_AGE_W{1'b1}};
  localparam [NK_NODE_X_W-1:0] X_FIRST = NK_X_WEST + 1'b1;
  localparam [NK_NODE_X_W-1:0] X_LAST = NK_X_EAST - 1'b1;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_NODE_X_W-1:0] rtr_x_i;
  input wire [NK_NODE_Y_W-1:0] rtr_y_i;
  input wire in_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  output wire in_credit_valid_o;
  output wire [NK_VCID_W-1:0] in_credit_vc_o;
  output wire [NK_VCS-1:0] head_valid_o;
  output wire [NK_VCS-1:0] head_first_o;
  output wire [NK_VCS-1:0] head_last_o;
  output wire [NK_VCS*NK_RTR_PORTS-1:0] head_route_o;
  output wire [NK_VCS-1:0] head_active_o;
  output wire [NK_VCS*NK_AGE_W-1:0] head_age_o;
  input wire [NK_VCID_W-1:0] rd_vc_i;
  input wire pop_i;
  input wire [NK_VCS-1:0] va_gnt_i;
  output wire [NK_FLIT_W-1:0] switch_flit_o;

  // ---------------------------------------------------------------- route function
  function [NK_RTR_PORTS-1:0] route_of;
    input [NK_NODE_X_W-1:0] dst_x;
    input [NK_NODE_Y_W-1:0] dst_y;
    input [NK_NODE_X_W-1:0] own_x;
    input [NK_NODE_Y_W-1:0] own_y;
    reg [NK_NODE_X_W-1:0] clamp_x;
    begin
      route_of = {NK_RTR_PORTS{1'b0}};
      if (dst_x < X_FIRST) begin
        clamp_x = X_FIRST;
      end else if (dst_x > X_LAST) begin
        clamp_x = X_LAST;
      end else begin
        clamp_x = dst_x;
      end
      if (clamp_x > own_x) begin
        route_of[NK_PORT_EAST] = 1'b1;
      end else if (clamp_x < own_x) begin
        route_of[NK_PORT_WEST] = 1'b1;
      end else if (dst_y > own_y) begin
        route_of[NK_PORT_SOUTH] = 1'b1;
      end else if (dst_y < own_y) begin
        route_of[NK_PORT_NORTH] = 1'b1;
      end else if (dst_x == NK_X_EAST) begin
        route_of[NK_PORT_EAST] = 1'b1;
      end else if (dst_x == NK_X_WEST) begin
        route_of[NK_PORT_WEST] = 1'b1;
      end else begin
        route_of[NK_PORT_LOCAL] = 1'b1;
      end
    end
  endfunction

  function is_first;
    input [NK_F_TYPE_W-1:0] flit_type;
    begin
      is_first = (flit_type == NK_FT_HEAD) || (flit_type == NK_FT_SINGLE);
    end
  endfunction

  function is_last;
    input [NK_F_TYPE_W-1:0] flit_type;
    begin
      is_last = (flit_type == NK_FT_TAIL) || (flit_type == NK_FT_SINGLE);
    end
  endfunction

  // ---------------------------------------------------------------- link decode
  wire [   NK_VCID_W-1:0] in_vc;
  wire [ NK_F_TYPE_W-1:0] in_type;
  wire [       DST_W-1:0] in_dst;
  wire [    NK_AGE_W-1:0] in_age;
  wire [NK_RTR_PORTS-1:0] in_route;
  wire [NK_PAYLOAD_W-1:0] in_payload;
  wire                    in_write;

  assign in_vc = {in_flit_i[NK_F_VNET], in_flit_i[NK_F_VC]};
  assign in_type = in_flit_i[NK_F_TYPE_LSB+:NK_F_TYPE_W];
  assign in_dst = in_flit_i[NK_F_DSTX_LSB+:DST_W];
  assign in_age = in_flit_i[NK_F_AGE_LSB+:NK_AGE_W];
  assign in_payload = in_flit_i[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W];
  assign in_route = route_of(
      in_flit_i[NK_F_DSTX_LSB+:NK_NODE_X_W], in_flit_i[NK_F_DSTY_LSB+:NK_NODE_Y_W], rtr_x_i, rtr_y_i
  );

  // A flit on a full VC breaks the credit protocol upstream. It is dropped
  // here so that the buffer pointers stay consistent, and the bound checker
  // flags it.
  reg [NK_CREDIT_W-1:0] buf_count_q[0:NK_VCS-1];
  assign in_write = in_valid_i && (buf_count_q[in_vc] != COUNT_FULL);

  // ---------------------------------------------------------------- VC state
  reg  [      SLOT_W-1:0] buf_rd_q    [0:NK_VCS-1];
  reg  [      SLOT_W-1:0] buf_wr_q    [0:NK_VCS-1];
  reg  [ NK_F_TYPE_W-1:0] buf_type_q  [ 0:SLOTS-1];
  reg  [       DST_W-1:0] buf_dst_q   [ 0:SLOTS-1];
  reg  [    NK_AGE_W-1:0] buf_age_q   [ 0:SLOTS-1];
  reg  [NK_RTR_PORTS-1:0] buf_route_q [ 0:SLOTS-1];
  reg  [      NK_VCS-1:0] vc_active_q;
  reg  [NK_RTR_PORTS-1:0] vc_route_q  [0:NK_VCS-1];
  reg  [    NK_AGE_W-1:0] vc_age_q    [0:NK_VCS-1];

  wire [      ADDR_W-1:0] head_addr   [0:NK_VCS-1];
  wire [      ADDR_W-1:0] wr_addr;
  wire [      ADDR_W-1:0] rd_addr;
  wire [      NK_VCS-1:0] vc_push;
  wire [      NK_VCS-1:0] vc_pop;
  wire [      NK_VCS-1:0] vc_first;
  wire [      NK_VCS-1:0] vc_last;

  assign wr_addr = {in_vc, buf_wr_q[in_vc]};
  assign rd_addr = {rd_vc_i, buf_rd_q[rd_vc_i]};

  genvar v;
  generate
    for (v = 0; v < NK_VCS; v = v + 1) begin : g_head
      localparam [NK_VCID_W-1:0] VC_ID = v;
      wire [NK_F_TYPE_W-1:0] flit_type;

      assign head_addr[v] = {VC_ID, buf_rd_q[v]};
      assign flit_type = buf_type_q[head_addr[v]];
      assign vc_push[v] = in_write && (in_vc == VC_ID);
      assign vc_pop[v] = pop_i && (rd_vc_i == VC_ID);
      assign vc_first[v] = is_first(flit_type);
      assign vc_last[v] = is_last(flit_type);

      assign head_valid_o[v] = (buf_count_q[v] != {NK_CREDIT_W{1'b0}});
      assign head_active_o[v] = vc_active_q[v];
      assign head_first_o[v] = vc_first[v];
      assign head_last_o[v] = vc_last[v];
      assign head_route_o[v*NK_RTR_PORTS+:NK_RTR_PORTS] = vc_active_q[v] ? vc_route_q[v]
                                                                       : buf_route_q[head_addr[v]];
      assign head_age_o[v*NK_AGE_W+:NK_AGE_W] = vc_first[v] ? buf_age_q[head_addr[v]] : vc_age_q[v];
    end
  endgenerate

  // ---------------------------------------------------------------- buffer and VC update
  // Head and single flits age in place at the head of their VC and leave
  // with that age. Body and tail flits keep their own field and compete with
  // the age of their packet, held per VC.
  integer vc;
  integer slot;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (vc = 0; vc < NK_VCS; vc = vc + 1) begin
        buf_count_q[vc] <= {NK_CREDIT_W{1'b0}};
        buf_rd_q[vc]    <= {SLOT_W{1'b0}};
        buf_wr_q[vc]    <= {SLOT_W{1'b0}};
        vc_route_q[vc]  <= {NK_RTR_PORTS{1'b0}};
        vc_age_q[vc]    <= {NK_AGE_W{1'b0}};
      end
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        buf_type_q[slot]  <= NK_FT_HEAD;
        buf_dst_q[slot]   <= {DST_W{1'b0}};
        buf_age_q[slot]   <= {NK_AGE_W{1'b0}};
        buf_route_q[slot] <= {NK_RTR_PORTS{1'b0}};
      end
      vc_active_q <= {NK_VCS{1'b0}};
    end else begin

      // arrival
      if (in_write) begin
        buf_type_q[wr_addr]  <= in_type;
        buf_dst_q[wr_addr]   <= in_dst;
        buf_age_q[wr_addr]   <= in_age;
        buf_route_q[wr_addr] <= in_route;
        buf_wr_q[in_vc]      <= buf_wr_q[in_vc] + 1'b1;
      end

      for (vc = 0; vc < NK_VCS; vc = vc + 1) begin

        // occupancy
        if (vc_push[vc] && !vc_pop[vc]) begin
          buf_count_q[vc] <= buf_count_q[vc] + 1'b1;
        end else if (!vc_push[vc] && vc_pop[vc]) begin
          buf_count_q[vc] <= buf_count_q[vc] - 1'b1;
        end

        // departure, or one more cycle of waiting
        if (vc_pop[vc]) begin
          buf_rd_q[vc] <= buf_rd_q[vc] + 1'b1;
          if (vc_first[vc]) begin
            vc_age_q[vc] <= buf_age_q[head_addr[vc]];
          end
        end else if (head_valid_o[vc]) begin
          if (vc_first[vc]) begin
            if (buf_age_q[head_addr[vc]] != AGE_MAX) begin
              buf_age_q[head_addr[vc]] <= buf_age_q[head_addr[vc]] + 1'b1;
            end
          end else if (vc_age_q[vc] != AGE_MAX) begin
            vc_age_q[vc] <= vc_age_q[vc] + 1'b1;
          end
        end

        // output VC held from head to tail
        if (vc_pop[vc] && vc_last[vc]) begin
          vc_active_q[vc] <= 1'b0;
        end else if (va_gnt_i[vc]) begin
          vc_active_q[vc] <= 1'b1;
          vc_route_q[vc]  <= buf_route_q[head_addr[vc]];
        end
      end
    end
  end

  // ---------------------------------------------------------------- payload buffer
  // Each slot is written through its own clock gate, which takes the place of
  // a write-enable multiplexer on every bit. The read register feeds stage 2
  // only, so it is loaded in every cycle.
  wire [NK_PAYLOAD_W-1:0] slot_payload[0:SLOTS-1];
  reg [NK_PAYLOAD_W-1:0] switch_payload_q;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      localparam [ADDR_W-1:0] SLOT_ID = s;
      wire                    slot_clk;
      reg  [NK_PAYLOAD_W-1:0] payload_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (in_write && (wr_addr == SLOT_ID)),
          .clk_o(slot_clk)
      );

      always @(posedge slot_clk) begin
        payload_q <= in_payload;
      end

      assign slot_payload[s] = payload_q;
    end
  endgenerate

  always @(posedge clk_i) begin
    switch_payload_q <= slot_payload[rd_addr];
  end

  // ---------------------------------------------------------------- traversal sideband
  reg [  NK_VCID_W-1:0] switch_vc_q;
  reg [NK_F_TYPE_W-1:0] switch_type_q;
  reg [      DST_W-1:0] switch_dst_q;
  reg [   NK_AGE_W-1:0] switch_age_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_vc_q   <= {NK_VCID_W{1'b0}};
      switch_type_q <= NK_FT_HEAD;
      switch_dst_q  <= {DST_W{1'b0}};
      switch_age_q  <= {NK_AGE_W{1'b0}};
    end else begin
      switch_vc_q   <= rd_vc_i;
      switch_type_q <= buf_type_q[rd_addr];
      switch_dst_q  <= buf_dst_q[rd_addr];
      switch_age_q  <= buf_age_q[rd_addr];
    end
  end

  assign switch_flit_o[NK_F_PAYLOAD_LSB+:NK_PAYLOAD_W] = switch_payload_q;
  assign switch_flit_o[NK_F_TYPE_LSB+:NK_F_TYPE_W]     = switch_type_q;
  assign switch_flit_o[NK_F_VNET]                      = switch_vc_q[1];
  assign switch_flit_o[NK_F_VC]                        = switch_vc_q[0];
  assign switch_flit_o[NK_F_DSTX_LSB+:DST_W]           = switch_dst_q;
  assign switch_flit_o[NK_F_AGE_LSB+:NK_AGE_W]         = switch_age_q;

  // ---------------------------------------------------------------- credit return
  reg                 credit_valid_q;
  reg [NK_VCID_W-1:0] credit_vc_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_q <= 1'b0;
      credit_vc_q    <= {NK_VCID_W{1'b0}};
    end else begin
      credit_valid_q <= pop_i;
      if (pop_i) begin
        credit_vc_q <= rd_vc_i;
      end
    end
  end

  assign in_credit_valid_o = credit_valid_q;
  assign in_credit_vc_o    = credit_vc_q;

endmodule
