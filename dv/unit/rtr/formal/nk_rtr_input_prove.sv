// ============================================================================
// nk_rtr_input_prove.sv : proof harness of the router input port
// ============================================================================

module nk_rtr_input_prove (
    input logic [2:0] rtr_x_i,
    input logic [1:0] rtr_y_i,
    input logic       in_valid_i,
    input logic [1:0] in_type_i,
    input logic [1:0] in_vc_i,
    input logic [2:0] in_dstx_i,
    input logic [1:0] in_dsty_i,
    input logic [5:0] in_age_i,
    input logic [1:0] in_tag_i,
    input logic [1:0] rd_vc_i,
    input logic       pop_i,
    input logic [3:0] va_gnt_i
);

  localparam int VCS = 4;
  localparam int PORTS = 5;
  localparam int FLIT_W = 143;
  localparam int TYPE_LSB = 128;
  localparam int VNET = 130;
  localparam int VC = 131;
  localparam int DSTX_LSB = 132;
  localparam int AGE_LSB = 137;
  localparam logic [5:0] AGE_MAX = '1;

  localparam logic [1:0] HEAD = 2'd0;
  localparam logic [1:0] BODY = 2'd1;
  localparam logic [1:0] TAIL = 2'd2;

  // Payload bit 0 marks flit A and bit 1 flit B, which follows A on its VC.
  localparam int TAG_A = 0;
  localparam int TAG_B = 1;

  // ---------------------------------------------------------------- clock and reset
  // The payload slots sit behind clock gates, so the proof runs with
  // multiclock on and the port clock is derived from the global clock.
  (* gclk *)wire  gclk;
  logic clk_i = 1'b0;
  logic started_q = 1'b0;

  always @(posedge gclk) clk_i <= !clk_i;

  always @(posedge clk_i) started_q <= 1'b1;

  wire        rst_ni = started_q;

  // ---------------------------------------------------------------- registered inputs
  // Inputs change only at the clock edge. The coordinates are loaded in the
  // reset cycle and held.
  logic [2:0] x_q;
  logic [1:0] y_q;
  logic       valid_q;
  logic [1:0] type_q;
  logic [1:0] vc_q;
  logic [2:0] dstx_q;
  logic [1:0] dsty_q;
  logic [5:0] age_in_q;
  logic [1:0] tag_q;
  logic [1:0] rd_vc_q;
  logic       pop_q;
  logic [3:0] va_gnt_q;

  always @(posedge clk_i) begin
    x_q      <= started_q ? x_q : rtr_x_i;
    y_q      <= started_q ? y_q : rtr_y_i;
    valid_q  <= in_valid_i;
    type_q   <= in_type_i;
    vc_q     <= in_vc_i;
    dstx_q   <= in_dstx_i;
    dsty_q   <= in_dsty_i;
    age_in_q <= in_age_i;
    tag_q    <= in_tag_i;
    rd_vc_q  <= rd_vc_i;
    pop_q    <= pop_i;
    va_gnt_q <= va_gnt_i;
  end

  // ---------------------------------------------------------------- port
  logic [   FLIT_W-1:0] in_flit;
  logic                 credit_valid;
  logic [          1:0] credit_vc;
  logic [      VCS-1:0] head_valid;
  logic [      VCS-1:0] head_first;
  logic [      VCS-1:0] head_last;
  logic [VCS*PORTS-1:0] head_route;
  logic [      VCS-1:0] head_active;
  logic [    VCS*6-1:0] head_age;
  logic [   FLIT_W-1:0] switch_flit;

  assign in_flit = {age_in_q, dsty_q, dstx_q, vc_q[0], vc_q[1], type_q, 126'd0, tag_q};

  nk_rtr_input u_input (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rtr_x_i          (x_q),
      .rtr_y_i          (y_q),
      .in_valid_i       (valid_q),
      .in_flit_i        (in_flit),
      .in_credit_valid_o(credit_valid),
      .in_credit_vc_o   (credit_vc),
      .head_valid_o     (head_valid),
      .head_first_o     (head_first),
      .head_last_o      (head_last),
      .head_route_o     (head_route),
      .head_active_o    (head_active),
      .head_age_o       (head_age),
      .rd_vc_i          (rd_vc_q),
      .pop_i            (pop_q),
      .va_gnt_i         (va_gnt_q),
      .switch_flit_o    (switch_flit)
  );

  // ---------------------------------------------------------------- routing from Section 6.1
  function automatic logic [4:0] xy_route(logic [2:0] dx, logic [1:0] dy, logic [2:0] x,
                                          logic [1:0] y);
    logic [2:0] cx;
    cx = (dx < 3'd1) ? 3'd1 : (dx > 3'd4) ? 3'd4 : dx;
    if (cx > x) xy_route = 5'b00100;
    else if (cx < x) xy_route = 5'b10000;
    else if (dy > y) xy_route = 5'b01000;
    else if (dy < y) xy_route = 5'b00010;
    else if (dx == 3'd5) xy_route = 5'b00100;
    else if (dx == 3'd0) xy_route = 5'b10000;
    else xy_route = 5'b00001;
  endfunction

  // ---------------------------------------------------------------- neighbours
  // The sender keeps four credits per VC and sends whole packets. The
  // allocators grant a VC only to an unallocated head or single flit at its
  // front, and pop only a flit whose VC is granted.
  logic [2:0] credit_q[VCS];
  logic       open_q  [VCS];

  for (genvar v = 0; v < VCS; v++) begin : g_vc
    wire sent = valid_q && vc_q == v[1:0];
    wire returned = credit_valid && credit_vc == v[1:0];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[v] <= 3'd4;
        open_q[v]   <= 1'b0;
      end else begin
        credit_q[v] <= credit_q[v] + 3'(returned) - 3'(sent);
        if (sent) open_q[v] <= (type_q == HEAD) || (type_q == BODY);
      end
    end

    always @(*) begin
      if (rst_ni) begin
        if (sent) assume (credit_q[v] != '0 && open_q[v] == (type_q == BODY || type_q == TAIL));
        if (va_gnt_q[v]) assume (head_valid[v] && head_first[v] && !head_active[v]);
        if (pop_q && rd_vc_q == v[1:0]) assume (head_active[v] || va_gnt_q[v]);
      end
    end

  end

  always @(*) begin
    if (!rst_ni) assume (!valid_q && !pop_q && va_gnt_q == '0);
    if (rst_ni) begin
      if (pop_q) assume (head_valid[rd_vc_q]);
      assume (x_q >= 3'd1 && x_q <= 3'd4);
      if (valid_q && type_q != BODY && type_q != TAIL) begin
        assume (dstx_q <= 3'd5);
        if (dstx_q == 3'd5) assume (dsty_q <= 2'd1);
      end
    end
  end

  // ---------------------------------------------------------------- reference queues
  // Type, destination and tags of the flits in each VC, in arrival order
  localparam int DEPTH = 4;

  typedef struct packed {
    logic [1:0] ftype;
    logic [4:0] dst;
    logic [1:0] tag;
  } entry_t;

  entry_t       queue_q [VCS] [DEPTH];
  logic   [2:0] fill_q  [VCS];

  // A packet is open at the front of a VC from the pop of its first flit to
  // the pop of its last.
  logic         packet_q[VCS];

  function automatic logic [4:0] front_route(int v);
    front_route = xy_route(queue_q[v][0].dst[2:0], queue_q[v][0].dst[4:3], x_q, y_q);
  endfunction

  for (genvar v = 0; v < VCS; v++) begin : g_queue
    wire push = valid_q && vc_q == v[1:0] && fill_q[v] != 3'(DEPTH);
    wire pop = pop_q && rd_vc_q == v[1:0];
    entry_t arrival;

    assign arrival = '{ftype: type_q, dst: {dsty_q, dstx_q}, tag: tag_q};

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_q[v] <= '0;
      end else begin
        fill_q[v] <= fill_q[v] + 3'(push) - 3'(pop);
      end
    end

    always @(posedge clk_i) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (pop) begin
          if (k + 1 < DEPTH && 3'(k + 1) < fill_q[v]) queue_q[v][k] <= queue_q[v][k+1];
          if (push && 3'(k + 1) == fill_q[v]) queue_q[v][k] <= arrival;
        end else if (push && 3'(k) == fill_q[v]) begin
          queue_q[v][k] <= arrival;
        end
      end
    end

    always @(*) begin
      if (rst_ni) begin
        assert (head_valid[v] == (fill_q[v] != '0));
        if (head_valid[v]) begin
          assert (head_first[v] == (queue_q[v][0].ftype == HEAD || queue_q[v][0].ftype == 2'd3));
          assert (head_last[v] == (queue_q[v][0].ftype == TAIL || queue_q[v][0].ftype == 2'd3));
        end
      end
    end
  end

  // ---------------------------------------------------------------- route
  // A waiting head or single names its XY port, and an allocated VC the
  // port of its packet's head.
  logic [4:0] route_q[VCS];

  for (genvar v = 0; v < VCS; v++) begin : g_route
    always @(posedge clk_i) begin
      if (va_gnt_q[v]) route_q[v] <= front_route(v);
    end

    always @(*) begin
      if (rst_ni && head_valid[v]) begin
        if (head_active[v])
          assert (head_route[v*PORTS+:PORTS] == route_q[v]);
          else if (head_first[v]) assert (head_route[v*PORTS+:PORTS] == front_route(v));
      end
    end
  end

  // ---------------------------------------------------------------- switch output
  // The flit read in a pop leaves on the switch in the next cycle with its
  // VC, type and tags, and its credit is returned in the same cycle.
  entry_t       popped_q;
  logic   [1:0] popped_vc_q;
  logic         popped_q_valid;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q_valid <= 1'b0;
      popped_vc_q    <= '0;
      popped_q       <= '0;
    end else begin
      popped_q_valid <= pop_q;
      popped_vc_q    <= rd_vc_q;
      popped_q       <= queue_q[rd_vc_q][0];
    end
  end

  always @(*) begin
    if (rst_ni) begin
      assert (credit_valid == popped_q_valid);
      if (popped_q_valid) begin
        assert (credit_vc == popped_vc_q);
        assert ({switch_flit[VNET], switch_flit[VC]} == popped_vc_q);
        assert (switch_flit[TYPE_LSB+:2] == popped_q.ftype);
        assert (switch_flit[1:0] == popped_q.tag);
        if (popped_q.ftype != BODY && popped_q.ftype != TAIL)
          assert (switch_flit[DSTX_LSB+:5] == popped_q.dst);
      end
    end
  end

  // ---------------------------------------------------------------- tags
  // A and B enter once each, B after A on the same VC. A leaves before B,
  // and neither leaves twice or without having entered.
  logic       a_in_q;
  logic       b_in_q;
  logic       a_out_q;
  logic       b_out_q;
  logic [1:0] a_vc_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_in_q  <= 1'b0;
      b_in_q  <= 1'b0;
      a_out_q <= 1'b0;
      b_out_q <= 1'b0;
      a_vc_q  <= '0;
    end else begin
      if (valid_q && tag_q[TAG_A]) begin
        a_in_q <= 1'b1;
        a_vc_q <= vc_q;
      end
      if (valid_q && tag_q[TAG_B]) b_in_q <= 1'b1;
      if (popped_q_valid && switch_flit[TAG_A]) a_out_q <= 1'b1;
      if (popped_q_valid && switch_flit[TAG_B]) b_out_q <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_ni) begin
      if (!valid_q) assume (tag_q == '0);
      assume (tag_q != 2'b11);
      if (valid_q && tag_q[TAG_A]) assume (!a_in_q);
      if (valid_q && tag_q[TAG_B]) assume (a_in_q && !b_in_q && vc_q == a_vc_q);
      if (popped_q_valid && switch_flit[TAG_A]) assert (a_in_q && !a_out_q);
      if (popped_q_valid && switch_flit[TAG_B]) assert (b_in_q && !b_out_q && a_out_q);
    end
  end

  // ---------------------------------------------------------------- age
  // The flit at the front ages by one in every cycle it waits, saturating,
  // and the next flit of an open packet takes over the age of the flit that
  // left.
  for (genvar v = 0; v < VCS; v++) begin : g_age
    wire        pop = pop_q && rd_vc_q == v[1:0];
    wire  [5:0] age = head_age[v*6+:6];
    logic       waited_q;
    logic [5:0] waited_age_q;
    logic       await_q;
    logic [5:0] left_age_q;

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q     <= 1'b0;
        waited_age_q <= '0;
        await_q      <= 1'b0;
        left_age_q   <= '0;
      end else begin
        waited_q     <= head_valid[v] && !pop;
        waited_age_q <= age;
        if (pop && !head_last[v]) begin
          await_q    <= 1'b1;
          left_age_q <= age;
        end else if (pop || head_valid[v]) begin
          await_q <= 1'b0;
        end
      end
    end

    always @(*) begin
      if (rst_ni && waited_q)
        assert (age == ((waited_age_q == AGE_MAX) ? AGE_MAX : waited_age_q + 6'd1));
      if (rst_ni && await_q && head_valid[v]) assert (age == left_age_q);

      if (rst_ni && await_q) begin
        assert (u_input.vc_age_q[v] == left_age_q);
        assert (packet_q[v]);
      end
    end
  end

  // ---------------------------------------------------------------- lemmas
  // The buffer holds the reference queue of each VC from its read pointer
  // on, the sender's credits and the returned ones add up to four, and the
  // tagged flits are where the flags say. These make the properties above
  // inductive.
  logic [1:0] slot_tag[4*VCS];

  for (genvar k = 0; k < 4 * VCS; k++) begin : g_slot_tag
    assign slot_tag[k] = u_input.g_slot[k].payload_q[1:0];
  end

  function automatic int tag_count(int bit_index);
    tag_count = 0;
    for (int v = 0; v < VCS; v++) begin
      for (int k = 0; k < DEPTH; k++) begin
        if (3'(k) < fill_q[v] && queue_q[v][k].tag[bit_index]) tag_count++;
      end
    end
  endfunction

  function automatic logic continues(logic [1:0] ftype);
    continues = ftype == BODY || ftype == TAIL;
  endfunction

  function automatic logic leaves_open(logic [1:0] ftype);
    leaves_open = ftype == HEAD || ftype == BODY;
  endfunction

  for (genvar v = 0; v < VCS; v++) begin : g_lemma
    wire [2:0] in_flight = 3'(credit_valid && credit_vc == v[1:0]);
    wire       pop = pop_q && rd_vc_q == v[1:0];

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) packet_q[v] <= 1'b0;
      else if (pop) packet_q[v] <= !head_last[v];
    end

    always @(*) begin
      if (rst_ni) begin
        if (fill_q[v] == '0)
          assert (open_q[v] == packet_q[v]);
          else assert (continues(queue_q[v][0].ftype) == packet_q[v]);
        for (int k = 0; k + 1 < DEPTH; k++) begin
          if (3'(k + 1) < fill_q[v])
            assert (continues(queue_q[v][k+1].ftype) == leaves_open(queue_q[v][k].ftype));
          if (3'(k + 1) == fill_q[v]) assert (open_q[v] == leaves_open(queue_q[v][k].ftype));
        end
        if (fill_q[v] == 3'(DEPTH)) assert (open_q[v] == leaves_open(queue_q[v][DEPTH-1].ftype));
      end
    end

    always @(*) begin
      if (rst_ni) begin
        assert (u_input.buf_count_q[v] == fill_q[v]);
        assert (u_input.buf_wr_q[v] == u_input.buf_rd_q[v] + fill_q[v][1:0]);
        assert (fill_q[v] <= 3'(DEPTH));
        assert (int'(credit_q[v]) + int'(fill_q[v]) + int'(in_flight) == 4);
        if (head_active[v]) assert (u_input.vc_route_q[v] == route_q[v]);
        for (int k = 0; k < DEPTH; k++) begin
          if (3'(k) < fill_q[v]) begin
            logic [3:0] slot;
            slot = {v[1:0], u_input.buf_rd_q[v] + 2'(k)};
            assert (u_input.buf_type_q[slot] == queue_q[v][k].ftype);
            assert (u_input.buf_dst_q[slot] == queue_q[v][k].dst);
            assert (u_input.buf_route_q[slot] == xy_route(
                queue_q[v][k].dst[2:0], queue_q[v][k].dst[4:3], x_q, y_q
            ));
            assert (slot_tag[slot] == queue_q[v][k].tag);
            if (queue_q[v][k].tag[TAG_A]) assert (v[1:0] == a_vc_q);
            if (queue_q[v][k].tag[TAG_B])
              assert (v[1:0] == a_vc_q && (a_out_q || (popped_q_valid && popped_q.tag[TAG_A])
                      || (k > 0 && queue_q[v][0].tag[TAG_A]) || (k > 1 && queue_q[v][1].tag[TAG_A])
                      || (k > 2 && queue_q[v][2].tag[TAG_A])));
          end
        end
      end
    end
  end

  always @(*) begin
    if (rst_ni) begin
      assert (tag_count(
          TAG_A
      ) + int'(popped_q_valid && popped_q.tag[TAG_A]) + int'(a_out_q) == int'(a_in_q));
      assert (tag_count(
          TAG_B
      ) + int'(popped_q_valid && popped_q.tag[TAG_B]) + int'(b_out_q) == int'(b_in_q));
      if (popped_q_valid && popped_q.tag[TAG_B]) assert (a_out_q);
      if (b_in_q) assert (a_in_q);
      assert (u_input.credit_valid_q == popped_q_valid);
    end
  end

  // ---------------------------------------------------------------- reach
  always @(*) begin
    if (rst_ni) begin
      cover (b_out_q && fill_q[0] == 3'(DEPTH));
    end
  end

endmodule
