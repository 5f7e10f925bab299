// ============================================================================
// nk_rtr_order_prove.sv : proof harness of router ordering and routing
// ============================================================================

module nk_rtr_order_prove (
    input logic [ 2:0] rtr_x_i,
    input logic [ 1:0] rtr_y_i,
    input logic [ 4:0] in_valid_i,
    input logic [ 9:0] in_type_i,
    input logic [ 9:0] in_vc_i,
    input logic [14:0] in_dstx_i,
    input logic [ 9:0] in_dsty_i,
    input logic [29:0] in_age_i,
    input logic [14:0] in_tag_i,
    input logic [ 4:0] out_credit_valid_i,
    input logic [ 9:0] out_credit_vc_i
);

  localparam int PORTS = 5;
  localparam int VCS = 4;
  localparam int FLIT_W = 143;
  localparam int TYPE_LSB = 128;
  localparam int VNET = 130;
  localparam int VC = 131;
  localparam int DSTX_LSB = 132;
  localparam int DSTY_LSB = 135;
  localparam int AGE_LSB = 137;

  localparam logic [1:0] HEAD = 2'd0;
  localparam logic [1:0] BODY = 2'd1;
  localparam logic [1:0] TAIL = 2'd2;
  localparam logic [1:0] SINGLE = 2'd3;

  localparam int LOCAL = 0;
  localparam int NORTH = 1;
  localparam int EAST = 2;
  localparam int SOUTH = 3;
  localparam int WEST = 4;

  // Payload bit 0 marks flit A, bit 1 flit B, bit 2 every flit of packet P.
  localparam int TAG_A = 0;
  localparam int TAG_B = 1;
  localparam int TAG_P = 2;

  // ---------------------------------------------------------------- clock and reset
  // The payload slots sit behind clock gates, so the proof runs with
  // multiclock on and the router clock is derived from the global clock.
  (* gclk *)wire  gclk;
  logic clk_i = 1'b0;
  logic started_q = 1'b0;

  always @(posedge gclk) clk_i <= !clk_i;

  always @(posedge clk_i) started_q <= 1'b1;

  wire rst_ni = started_q;

  // ---------------------------------------------------------------- registered inputs
  // Inputs change only at the clock edge, as they would from flip-flops.
  // The coordinates are picked by the solver and kept for the run.
  logic [2:0] x_q;
  logic [1:0] y_q;
  logic [4:0] valid_q;
  logic [9:0] type_q;
  logic [9:0] vc_q;
  logic [14:0] dstx_q;
  logic [9:0] dsty_q;
  logic [29:0] age_q;
  logic [14:0] tag_q;
  logic [4:0] credit_valid_q;
  logic [9:0] credit_vc_q;

  always @(posedge clk_i) begin
    valid_q        <= in_valid_i;
    type_q         <= in_type_i;
    vc_q           <= in_vc_i;
    dstx_q         <= in_dstx_i;
    dsty_q         <= in_dsty_i;
    age_q          <= in_age_i;
    tag_q          <= in_tag_i;
    credit_valid_q <= out_credit_valid_i;
    credit_vc_q    <= out_credit_vc_i;
  end

  // Loaded in the reset cycle and held, so that no pass folds them away
  always @(posedge clk_i) begin
    x_q <= started_q ? x_q : rtr_x_i;
    y_q <= started_q ? y_q : rtr_y_i;
  end

  // ---------------------------------------------------------------- router
  logic [PORTS*FLIT_W-1:0] in_flit;
  logic [       PORTS-1:0] in_credit_valid;
  logic [     PORTS*2-1:0] in_credit_vc;
  logic [       PORTS-1:0] out_valid;
  logic [PORTS*FLIT_W-1:0] out_flit;

  // vc_q holds the VC as {vnet, vc}, and the flit carries vnet in bit 130.
  for (genvar p = 0; p < PORTS; p++) begin : g_flit
    assign in_flit[p*FLIT_W+:FLIT_W] = {
      age_q[p*6+:6],
      dsty_q[p*2+:2],
      dstx_q[p*3+:3],
      vc_q[p*2],
      vc_q[p*2+1],
      type_q[p*2+:2],
      125'd0,
      tag_q[p*3+:3]
    };
  end

  nk_rtr u_rtr (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .rtr_x_i               (x_q),
      .rtr_y_i               (y_q),
      .rtr_in_valid_i        (valid_q),
      .rtr_in_flit_i         (in_flit),
      .rtr_in_credit_valid_o (in_credit_valid),
      .rtr_in_credit_vc_o    (in_credit_vc),
      .rtr_out_valid_o       (out_valid),
      .rtr_out_flit_o        (out_flit),
      .rtr_out_credit_valid_i(credit_valid_q),
      .rtr_out_credit_vc_i   (credit_vc_q)
  );

  // ---------------------------------------------------------------- routing from Section 6.1
  function automatic logic [2:0] xy_port(logic [2:0] dx, logic [1:0] dy, logic [2:0] x,
                                         logic [1:0] y);
    logic [2:0] cx;
    cx = (dx < 3'd1) ? 3'd1 : (dx > 3'd4) ? 3'd4 : dx;
    if (cx > x) xy_port = 3'(EAST);
    else if (cx < x) xy_port = 3'(WEST);
    else if (dy > y) xy_port = 3'(SOUTH);
    else if (dy < y) xy_port = 3'(NORTH);
    else if (dx == 3'd5) xy_port = 3'(EAST);
    else if (dx == 3'd0) xy_port = 3'(WEST);
    else xy_port = 3'(LOCAL);
  endfunction

  // Ports on the mesh boundary that lead to no node
  logic [PORTS-1:0] tied;

  always @(*) begin
    tied = '0;
    tied[NORTH] = y_q == 2'd0;
    tied[SOUTH] = y_q == 2'd3;
    tied[EAST] = x_q == 3'd4 && y_q > 2'd1;
  end

  // ---------------------------------------------------------------- neighbours
  // Each upstream sender keeps credits per VC and sends well-formed packets
  // to valid nodes. Each downstream receiver returns one credit per flit it
  // holds.
  logic [2:0] send_credit_q[PORTS][VCS];
  logic       open_q       [PORTS][VCS];
  logic [2:0] held_q       [PORTS][VCS];

  for (genvar p = 0; p < PORTS; p++) begin : g_link
    wire [1:0] ftype = type_q[p*2+:2];
    wire [1:0] fvc = vc_q[p*2+:2];
    wire [2:0] dx = dstx_q[p*3+:3];
    wire [1:0] dy = dsty_q[p*2+:2];

    for (genvar v = 0; v < VCS; v++) begin : g_vc
      wire sent = valid_q[p] && fvc == v[1:0];
      wire returned = in_credit_valid[p] && in_credit_vc[p*2+:2] == v[1:0];
      wire out_sent = out_valid[p] && out_flit[p*FLIT_W+VNET] == v[1] && out_flit[p*FLIT_W+VC] == v[0];
      wire out_returned = credit_valid_q[p] && credit_vc_q[p*2+:2] == v[1:0];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          send_credit_q[p][v] <= 3'd4;
          open_q[p][v]        <= 1'b0;
          held_q[p][v]        <= '0;
        end else begin
          send_credit_q[p][v] <= send_credit_q[p][v] + 3'(returned) - 3'(sent);
          if (sent) open_q[p][v] <= (ftype == HEAD) || (ftype == BODY);
          held_q[p][v] <= held_q[p][v] + 3'(out_sent) - 3'(out_returned);
        end
      end

      always @(*) begin
        if (rst_ni && sent) begin
          assume (send_credit_q[p][v] != '0);
          assume (open_q[p][v] == (ftype == BODY || ftype == TAIL));
        end
        if (rst_ni && out_returned) assume (held_q[p][v] != '0);
      end
    end

    always @(*) begin
      if (!rst_ni || tied[p]) begin
        assume (!valid_q[p]);
        assume (!credit_valid_q[p]);
      end
      if (valid_q[p] && (ftype == HEAD || ftype == SINGLE)) begin
        assume (dx <= 3'd5);
        if (dx == 3'd5) assume (dy <= 2'd1);
      end
      assume (x_q >= 3'd1 && x_q <= 3'd4);
    end

    // No flit leaves through a port that leads to no node.
    always @(*) begin
      if (rst_ni && tied[p]) assert (!out_valid[p]);
    end
  end

  // ---------------------------------------------------------------- tagged flits
  // A and B enter at most once each, B after A and on the same input VC.
  // P is one packet, on any input VC.
  logic       a_in_q;
  logic       b_in_q;
  logic       a_out_q;
  logic       b_out_q;
  logic [2:0] a_port_q;
  logic [1:0] a_vc_q;
  logic [2:0] a_exit_q;
  logic       p_in_q;
  logic       p_closed_q;
  logic [2:0] p_port_q;
  logic [1:0] p_vc_q;
  logic [2:0] p_exit_q;
  logic       p_out_open_q;
  logic       p_out_done_q;
  logic [2:0] route_q      [PORTS][VCS];

  logic       a_enter;
  logic       b_enter;
  logic       p_enter;
  logic       p_enter_last;
  logic [2:0] a_exit;
  logic [2:0] p_exit;
  logic [2:0] enter_port;
  logic [1:0] enter_vc;

  always @(*) begin
    a_enter      = 1'b0;
    b_enter      = 1'b0;
    p_enter      = 1'b0;
    p_enter_last = 1'b0;
    a_exit       = '0;
    p_exit       = '0;
    enter_port   = '0;
    enter_vc     = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (valid_q[p]) begin
        logic [1:0] ftype;
        logic [1:0] fvc;
        logic [2:0] exit_port;
        ftype = type_q[p*2+:2];
        fvc = vc_q[p*2+:2];
        exit_port = (ftype == HEAD || ftype == SINGLE) ?
            xy_port(dstx_q[p*3+:3], dsty_q[p*2+:2], x_q, y_q) : route_q[p][fvc];
        if (tag_q[p*3+TAG_A]) begin
          a_enter    = 1'b1;
          a_exit     = exit_port;
          enter_port = 3'(p);
          enter_vc   = fvc;
        end
        if (tag_q[p*3+TAG_B]) begin
          b_enter    = 1'b1;
          enter_port = 3'(p);
          enter_vc   = fvc;
        end
        if (tag_q[p*3+TAG_P]) begin
          p_enter      = 1'b1;
          p_enter_last = (ftype == TAIL || ftype == SINGLE);
          p_exit       = exit_port;
          enter_port   = 3'(p);
          enter_vc     = fvc;
        end
      end
    end
  end

  always @(*) begin
    if (rst_ni) begin
      assume (32'($countones(tag_q)) <= 1);
      for (int p = 0; p < PORTS; p++) begin
        if (!valid_q[p]) assume (tag_q[p*3+:3] == '0);
      end
      if (a_enter) assume (!a_in_q);
      if (b_enter) assume (a_in_q && !b_in_q && enter_port == a_port_q && enter_vc == a_vc_q);
      if (p_enter && !p_in_q)
        assume (type_q[enter_port*2+:2] == HEAD || type_q[enter_port*2+:2] == SINGLE);
      if (p_enter && p_in_q) assume (!p_closed_q && enter_port == p_port_q && enter_vc == p_vc_q);
      if (p_in_q && !p_closed_q && valid_q[p_port_q] && vc_q[p_port_q*2+:2] == p_vc_q)
        assume (tag_q[p_port_q*3+TAG_P]);
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_route
    for (genvar v = 0; v < VCS; v++) begin : g_vc
      always @(posedge clk_i) begin
        if (valid_q[p] && vc_q[p*2+:2] == v[1:0] && type_q[p*2+:2] == HEAD)
          route_q[p][v] <= xy_port(dstx_q[p*3+:3], dsty_q[p*2+:2], x_q, y_q);
      end
    end
  end

  // ---------------------------------------------------------------- exits
  logic a_exit_now;
  logic b_exit_now;
  logic p_exit_now;
  logic p_exit_last;
  logic other_on_p_vc;
  logic [2:0] exits_a;
  logic [2:0] exits_b;

  always @(*) begin
    a_exit_now    = 1'b0;
    b_exit_now    = 1'b0;
    p_exit_now    = 1'b0;
    p_exit_last   = 1'b0;
    other_on_p_vc = 1'b0;
    exits_a       = '0;
    exits_b       = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (out_valid[p]) begin
        logic [FLIT_W-1:0] flit;
        logic [1:0] fvc;
        flit = out_flit[p*FLIT_W+:FLIT_W];
        fvc  = {flit[VNET], flit[VC]};
        if (flit[TAG_A]) begin
          a_exit_now = 1'b1;
          exits_a    = exits_a + 1'b1;
          if (a_in_q) begin
            assert (p == int'(a_exit_q));
            assert (fvc == a_vc_q);
          end
        end
        if (flit[TAG_B]) begin
          b_exit_now = 1'b1;
          exits_b    = exits_b + 1'b1;
        end
        if (flit[TAG_P]) begin
          p_exit_now  = 1'b1;
          p_exit_last = flit[TYPE_LSB+:2] == TAIL || flit[TYPE_LSB+:2] == SINGLE;
          if (p_in_q) begin
            assert (p == int'(p_exit_q));
            assert (fvc == p_vc_q);
          end
        end else if (p_out_open_q && p == int'(p_exit_q) && fvc == p_vc_q) begin
          other_on_p_vc = 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_in_q       <= 1'b0;
      b_in_q       <= 1'b0;
      a_out_q      <= 1'b0;
      b_out_q      <= 1'b0;
      a_port_q     <= '0;
      a_vc_q       <= '0;
      a_exit_q     <= '0;
      p_in_q       <= 1'b0;
      p_closed_q   <= 1'b0;
      p_port_q     <= '0;
      p_vc_q       <= '0;
      p_exit_q     <= '0;
      p_out_open_q <= 1'b0;
      p_out_done_q <= 1'b0;
    end else begin
      if (a_enter) begin
        a_in_q   <= 1'b1;
        a_port_q <= enter_port;
        a_vc_q   <= enter_vc;
        a_exit_q <= a_exit;
      end
      if (b_enter) b_in_q <= 1'b1;
      if (a_exit_now) a_out_q <= 1'b1;
      if (b_exit_now) b_out_q <= 1'b1;
      if (p_enter) begin
        p_in_q <= 1'b1;
        if (p_enter_last) p_closed_q <= 1'b1;
        if (!p_in_q) begin
          p_port_q <= enter_port;
          p_vc_q   <= enter_vc;
          p_exit_q <= p_exit;
        end
      end
      if (p_exit_now) begin
        p_out_open_q <= !p_exit_last;
        if (p_exit_last) p_out_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- order, loss and duplication
  always @(*) begin
    if (rst_ni) begin
      // nothing leaves that did not enter, and nothing leaves twice
      if (a_exit_now) assert (a_in_q && !a_out_q && exits_a == 3'd1);
      if (b_exit_now) assert (b_in_q && !b_out_q && exits_b == 3'd1);
      if (p_exit_now) assert (p_in_q && !p_out_done_q);

      // flits of one input VC leave in the order they came
      if (b_exit_now) assert (a_out_q);

      // no other packet's flit on P's output VC between its head and tail
      assert (!other_on_p_vc);
    end
  end

  // ---------------------------------------------------------------- reach
  always @(*) begin
    if (rst_ni) begin
      cover (b_exit_now);
      cover (p_out_done_q && p_port_q != p_exit_q && b_out_q);
    end
  end

endmodule
