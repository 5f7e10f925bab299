// ============================================================================
// nk_rtr_alloc_prove.sv : proof harness of the router allocators
// ============================================================================

module nk_rtr_alloc_prove #(
    parameter int INPUTS = 5
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [ 19:0] arrive_i,
    input logic [ 19:0] last_i,
    input logic [ 59:0] port_i,
    input logic [119:0] age_i,
    input logic [ 19:0] credit_ok_i
);

  localparam int PORTS = 5;
  localparam int VCS = 4;
  localparam int IN_VCS = PORTS * VCS;
  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // ---------------------------------------------------------------- reset
  logic started_q = 1'b0;

  always @(posedge clk_i) started_q <= 1'b1;

  always @(*) begin
    assume (rst_ni == started_q);
  end

  // ---------------------------------------------------------------- allocators
  logic [      IN_VCS-1:0] head_valid;
  logic [      IN_VCS-1:0] head_first;
  logic [      IN_VCS-1:0] head_last;
  logic [IN_VCS*PORTS-1:0] head_route;
  logic [      IN_VCS-1:0] head_active;
  logic [IN_VCS*AGE_W-1:0] head_age;
  logic [      IN_VCS-1:0] vc_free;
  logic [     PORTS*2-1:0] rd_vc;
  logic [       PORTS-1:0] pop;
  logic [      IN_VCS-1:0] va_gnt;
  logic [      IN_VCS-1:0] va_set;
  logic [       PORTS-1:0] move;
  logic [ PORTS*PORTS-1:0] move_src;
  logic [     PORTS*2-1:0] move_vc;
  logic [       PORTS-1:0] move_last;

  nk_rtr_alloc u_alloc (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (head_valid),
      .head_first_i (head_first),
      .head_last_i  (head_last),
      .head_route_i (head_route),
      .head_active_i(head_active),
      .head_age_i   (head_age),
      .credit_ok_i  (credit_ok_i),
      .vc_free_i    (vc_free),
      .rd_vc_o      (rd_vc),
      .pop_o        (pop),
      .va_gnt_o     (va_gnt),
      .va_set_o     (va_set),
      .move_o       (move),
      .move_src_o   (move_src),
      .move_vc_o    (move_vc),
      .move_last_o  (move_last)
  );

  // ---------------------------------------------------------------- input VC heads
  // Each input VC shows the flit at its front as nk_rtr_input does. A flit
  // stays until it is popped, and it ages by one in every cycle it waits,
  // saturating. The flit behind it, its type, route and arrival age are
  // chosen freely, except that a packet keeps its route and its age runs on
  // from head to tail.
  logic [IN_VCS-1:0] flit_pop;
  logic [IN_VCS-1:0] open_q;
  logic [       4:0] route_q  [IN_VCS];
  logic [       5:0] age_q    [IN_VCS];

  for (genvar iv = 0; iv < IN_VCS; iv++) begin : g_head
    localparam int IN = iv / VCS;
    localparam int VC = iv % VCS;
    wire [2:0] port = port_i[iv*3+:3];
    wire       open_next;

    assign flit_pop[iv] = pop[IN] && (rd_vc[IN*2+:2] == VC[1:0]);
    assign open_next = flit_pop[iv] ? !head_last[iv] : open_q[iv];

    // INPUTS cuts the run down to the first inputs, which keeps every
    // output and VC.
    always @(*) begin
      assume (port < PORTS);
      if (IN >= INPUTS) assume (!arrive_i[iv]);
      if (rst_ni && IN >= INPUTS) assert (!head_valid[iv]);
    end

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid[iv]  <= 1'b0;
        head_first[iv]  <= 1'b1;
        head_last[iv]   <= 1'b0;
        head_active[iv] <= 1'b0;
        open_q[iv]      <= 1'b0;
        route_q[iv]     <= 5'd1;
        age_q[iv]       <= '0;
      end else begin
        open_q[iv] <= open_next;

        // VC held from head to tail
        if (flit_pop[iv] && head_last[iv]) head_active[iv] <= 1'b0;
        else if (va_gnt[iv]) head_active[iv] <= 1'b1;

        // front of the VC
        if (head_valid[iv] && !flit_pop[iv]) begin
          if (age_q[iv] != AGE_MAX) age_q[iv] <= age_q[iv] + 1'b1;
        end else begin
          head_valid[iv] <= arrive_i[iv];
          head_first[iv] <= !open_next;
          head_last[iv]  <= last_i[iv];
          if (!open_next) begin
            route_q[iv] <= 5'd1 << port;
            age_q[iv]   <= age_i[iv*AGE_W+:AGE_W];
          end
        end
      end
    end

    assign head_route[iv*PORTS+:PORTS] = route_q[iv];
    assign head_age[iv*AGE_W+:AGE_W]   = age_q[iv];

    // state invariants for induction
    always @(*) begin
      if (rst_ni) begin
        assert (route_q[iv] != '0 && (route_q[iv] & (route_q[iv] - 1'b1)) == '0);
        assert (!open_q[iv] || head_active[iv]);
        assert (!head_active[iv] || open_q[iv] || (head_valid[iv] && head_first[iv]));
        assert (!head_valid[iv] || head_first[iv] == !open_q[iv]);
      end
    end
  end

  // ---------------------------------------------------------------- output VC ownership
  // Free until allocated, busy until the tail that holds it wins the switch,
  // as in nk_rtr_out. Credits are left to the environment.
  logic [IN_VCS-1:0] busy_q;

  for (genvar ov = 0; ov < IN_VCS; ov++) begin : g_out
    localparam int OUT = ov / VCS;
    localparam int VC = ov % VCS;
    wire sent = move[OUT] && (move_vc[OUT*2+:2] == VC[1:0]);

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) busy_q[ov] <= 1'b0;
      else if (sent && move_last[OUT]) busy_q[ov] <= 1'b0;
      else if (va_set[ov]) busy_q[ov] <= 1'b1;
    end

    assign vc_free[ov] = !busy_q[ov];
  end

  // ---------------------------------------------------------------- moves
  // A move takes the flit popped from one input VC to the output that its
  // route names, on the output VC of the same {vnet, vc}, and only the input
  // VC that holds that output VC moves on it, so packets never interleave.
  logic [       2:0] owner_q     [IN_VCS];
  logic [       2:0] granted     [IN_VCS];
  logic [IN_VCS-1:0] granted_any;

  always @(*) begin
    for (int ov = 0; ov < IN_VCS; ov++) begin
      granted[ov]     = '0;
      granted_any[ov] = 1'b0;
    end
    for (int iv = 0; iv < IN_VCS; iv++) begin
      for (int o = 0; o < PORTS; o++) begin
        if (va_gnt[iv] && route_q[iv][o]) begin
          granted[o*VCS+iv%VCS]     = 3'(iv / VCS);
          granted_any[o*VCS+iv%VCS] = 1'b1;
        end
      end
    end
  end

  for (genvar ov = 0; ov < IN_VCS; ov++) begin : g_owner
    localparam int OUT = ov / VCS;
    localparam int VC = ov % VCS;

    always @(posedge clk_i) begin
      if (va_set[ov]) owner_q[ov] <= granted[ov];
    end

    always @(*) begin
      if (rst_ni) begin
        assert (va_set[ov] == granted_any[ov]);
        if (busy_q[ov]) begin
          assert (owner_q[ov] < PORTS);
          assert (head_active[int'(owner_q[ov])*VCS+VC]);
          assert (route_q[int'(owner_q[ov])*VCS+VC] == 5'(1 << OUT));
        end
      end
    end
  end

  for (genvar iv = 0; iv < IN_VCS; iv++) begin : g_active
    localparam int IN = iv / VCS;
    localparam int VC = iv % VCS;

    always @(*) begin
      if (rst_ni && head_active[iv]) begin
        for (int o = 0; o < PORTS; o++) begin
          if (route_q[iv][o]) assert (busy_q[o*VCS+VC] && owner_q[o*VCS+VC] == 3'(IN));
        end
      end
    end
  end

  for (genvar o = 0; o < PORTS; o++) begin : g_move
    logic [2:0] src;
    logic [1:0] vc;

    always @(*) begin
      src = '0;
      for (int i = 0; i < PORTS; i++) if (move_src[o*PORTS+i]) src = 3'(i);
      vc = move_vc[o*2+:2];
    end

    always @(*) begin
      if (rst_ni && move[o]) begin
        assert ((move_src[o*PORTS+:PORTS] & (move_src[o*PORTS+:PORTS] - 1'b1)) == '0);
        assert (pop[src] && rd_vc[src*2+:2] == vc);
        assert (route_q[int'(src)*VCS+int'(vc)] == 5'(1 << o));
        assert ((busy_q[o*VCS+int'(vc)] && owner_q[o*VCS+int'(vc)] == src)
                || (va_set[o*VCS+int'(vc)] && granted[o*VCS+int'(vc)] == src));
      end
    end
  end

  for (genvar i = 0; i < PORTS; i++) begin : g_pop
    logic [PORTS-1:0] takers;

    always @(*) begin
      for (int o = 0; o < PORTS; o++) takers[o] = move[o] && move_src[o*PORTS+i];
      if (rst_ni) assert (pop[i] == (takers != '0) && (takers & (takers - 1'b1)) == '0);
    end
  end

  // ---------------------------------------------------------------- arbiter state
  logic [1:0] in_ptr [PORTS];
  logic [3:0] in_gnt [PORTS];
  logic [2:0] out_ptr[PORTS];
  logic [4:0] out_gnt[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_arb
    assign in_ptr[p]  = u_alloc.g_sa_in[p].u_arb.arb_ptr_q;
    assign in_gnt[p]  = u_alloc.g_sa_in[p].gnt;
    assign out_ptr[p] = u_alloc.g_sa_out[p].u_arb.arb_ptr_q;
    assign out_gnt[p] = u_alloc.g_sa_out[p].gnt;
  end

  // Distance from the pointer, as the arbiters rank their requesters
  // Five-way pointers never leave the range of their requesters.
  for (genvar o = 0; o < PORTS; o++) begin : g_ptr
    for (genvar v = 0; v < VCS; v++) begin : g_vc
      always @(*) begin
        if (rst_ni) assert (u_alloc.g_va_out[o].g_va_vc[v].u_arb.arb_ptr_q < PORTS);
      end
    end

    always @(*) begin
      if (rst_ni) assert (out_ptr[o] < PORTS);
    end
  end

  function automatic logic [1:0] rank4(logic [1:0] idx, logic [1:0] ptr);
    rank4 = idx - ptr;
  endfunction

  function automatic logic [2:0] rank5(logic [2:0] idx, logic [2:0] ptr);
    rank5 = (idx >= ptr) ? idx - ptr : idx + 3'd5 - ptr;
  endfunction

  // ---------------------------------------------------------------- victim
  // Any one input VC, fixed for the run. The register has no reset, so the
  // solver picks its value.
  logic [4:0] victim;

  always @(posedge clk_i) victim <= victim;

  always @(*) begin
    assume (victim < INPUTS * VCS);
  end

  logic [2:0] vin;
  logic [1:0] vvc;
  logic [2:0] vout;
  logic [5:0] vage;
  logic       vvalid;
  logic       vfirst;
  logic       vactive;
  logic       vpop;
  logic       vva_req;
  logic       vva_gnt;
  logic       vcredit;
  logic       vfree;
  logic [1:0] vin_ptr;
  logic [3:0] vin_gnt;
  logic [2:0] vout_ptr;
  logic [4:0] vout_gnt;
  logic       vmove;
  logic [5:0] vin_age  [VCS];

  always @(*) begin
    vin     = '0;
    vvc     = '0;
    vout    = '0;
    vage    = '0;
    vvalid  = 1'b0;
    vfirst  = 1'b0;
    vactive = 1'b0;
    vpop    = 1'b0;
    vva_req = 1'b0;
    vva_gnt = 1'b0;
    for (int iv = 0; iv < IN_VCS; iv++) begin
      if (victim == iv[4:0]) begin
        vin     = 3'(iv / VCS);
        vvc     = 2'(iv % VCS);
        vage    = age_q[iv];
        vvalid  = head_valid[iv];
        vfirst  = head_first[iv];
        vactive = head_active[iv];
        vpop    = flit_pop[iv];
        vva_req = u_alloc.va_req[iv];
        vva_gnt = va_gnt[iv];
        for (int p = 0; p < PORTS; p++) begin
          if (route_q[iv][p]) vout = 3'(p);
        end
      end
    end

    vcredit  = 1'b0;
    vfree    = 1'b0;
    vin_ptr  = '0;
    vin_gnt  = '0;
    vout_ptr = '0;
    vout_gnt = '0;
    vmove    = 1'b0;
    for (int w = 0; w < VCS; w++) vin_age[w] = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (vout == p[2:0]) begin
        vcredit  = credit_ok_i[p*VCS+int'(vvc)];
        vfree    = vc_free[p*VCS+int'(vvc)];
        vout_ptr = out_ptr[p];
        vout_gnt = out_gnt[p];
        vmove    = move[p];
      end
      if (vin == p[2:0]) begin
        vin_ptr = in_ptr[p];
        vin_gnt = in_gnt[p];
        for (int w = 0; w < VCS; w++) vin_age[w] = age_q[p*VCS+w];
      end
    end
  end

  wire  valloc = vvalid && vactive;
  wire  vhead = vvalid && !vactive && vfirst;
  wire  vsat = vage == AGE_MAX;

  // Only the victim's packet sends on the output VC it holds, so a credit
  // that has come stays until the victim moves.
  logic credit_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) credit_q <= 1'b0;
    else credit_q <= valloc && vcredit && !vpop;
  end

  always @(*) begin
    if (rst_ni && credit_q && valloc) assume (vcredit);
  end

  // ---------------------------------------------------------------- waits before the age saturates
  // Cycles that an allocated flit with a credit waits for the switch, and
  // cycles that a head finds its output VC free with a credit and is not
  // granted it, each against the cycles spent at the saturated age
  localparam int COUNT_W = 12;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [COUNT_W-1:0] sa_wait_q;
  logic [COUNT_W-1:0] sa_sat_q;
  logic [COUNT_W-1:0] va_wait_q;
  logic [COUNT_W-1:0] va_sat_q;
  wire                sa_waits = valloc && vcredit && !vpop;
  wire                va_waits = vhead && vfree && vcredit && !vva_gnt;

  function automatic logic [COUNT_W-1:0] step(logic [COUNT_W-1:0] count);
    step = (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sa_wait_q <= '0;
      sa_sat_q  <= '0;
      va_wait_q <= '0;
      va_sat_q  <= '0;
    end else begin
      if (sa_waits) begin
        sa_wait_q <= step(sa_wait_q);
        if (vsat) sa_sat_q <= step(sa_sat_q);
      end else if (!valloc || vpop) begin
        sa_wait_q <= '0;
        sa_sat_q  <= '0;
      end

      if (!vhead || vva_gnt) begin
        va_wait_q <= '0;
        va_sat_q  <= '0;
      end else if (va_waits) begin
        va_wait_q <= step(va_wait_q);
        if (vsat) va_sat_q <= step(va_sat_q);
      end
    end
  end

  always @(*) begin
    if (rst_ni) begin
      assert ({1'b0, sa_wait_q} <= (COUNT_W + 1)'(vage) + sa_sat_q || sa_sat_q == COUNT_MAX);
      assert ({1'b0, va_wait_q} <= (COUNT_W + 1)'(vage) + va_sat_q || va_sat_q == COUNT_MAX);
      assert (vsat || (sa_sat_q == '0 && va_sat_q == '0));
    end
  end

  // ---------------------------------------------------------------- VC allocation bound
  // Each loss at the saturated age goes to a saturated head nearer the
  // pointer of the output VC's arbiter, which then moves past it, so the
  // victim loses at most its distance from that pointer, four at most.
  // Together with the age phase, a head loses its output VC at most 67
  // times.
  localparam int VA_BOUND = 67;

  logic [        2:0] va_ptr;
  logic [IN_VCS*3-1:0] va_ptrs;

  for (genvar o = 0; o < PORTS; o++) begin : g_va_ptr
    for (genvar v = 0; v < VCS; v++) begin : g_vc
      assign va_ptrs[(o*VCS+v)*3+:3] = u_alloc.g_va_out[o].g_va_vc[v].u_arb.arb_ptr_q;
    end
  end

  always @(*) begin
    va_ptr = '0;
    for (int ov = 0; ov < IN_VCS; ov++) begin
      if (vout == 3'(ov / VCS) && vvc == 2'(ov % VCS)) va_ptr = va_ptrs[ov*3+:3];
    end
  end

  always @(*) begin
    if (rst_ni && vhead && vsat) assert (int'(va_sat_q) + int'(rank5(vin, va_ptr)) <= 4);
    if (rst_ni) assert (int'(va_wait_q) <= VA_BOUND);
  end

  // ---------------------------------------------------------------- VC allocation eligibility
  // A head asks for its output VC exactly when it is free with a credit, the
  // same condition for every head that wants it.
  always @(*) begin
    if (rst_ni && vhead) assert (vva_req == (vfree && vcredit));
  end

  // ---------------------------------------------------------------- switch allocation, input stage
  // A saturated allocated flit with a credit is picked by its input, or the
  // pick is a saturated VC nearer the pointer. The victim's rank never
  // grows while it waits and shrinks whenever another VC of its input moves.
  wire        vsa_req = valloc && vcredit && vsat;
  logic [1:0] in_rank_q;
  logic       in_wait_q;
  logic       in_other_q;

  always @(*) begin
    if (rst_ni && vsa_req && !vin_gnt[vvc]) begin
      for (int w = 0; w < VCS; w++) begin
        if (vin_gnt[w]) begin
          assert (vin_age[w] == AGE_MAX);
          assert (rank4(2'(w), vin_ptr) < rank4(vvc, vin_ptr));
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_rank_q  <= '0;
      in_wait_q  <= 1'b0;
      in_other_q <= 1'b0;
    end else begin
      in_rank_q  <= rank4(vvc, vin_ptr);
      in_wait_q  <= vsa_req && !vpop;
      in_other_q <= pop[vin] && !vpop;
    end
  end

  always @(*) begin
    if (rst_ni && in_wait_q) begin
      if (in_other_q)
        assert (rank4(vvc, vin_ptr) < in_rank_q);
        else assert (rank4(vvc, vin_ptr) == in_rank_q);
    end
  end

  // ---------------------------------------------------------------- switch allocation, output stage
  // Once picked, the victim loses its output only to a saturated pick nearer
  // the pointer, and every move of another input through that output
  // shrinks the victim's rank there.
  wire        vpicked = vsa_req && vin_gnt[vvc];
  logic [2:0] out_rank_q;
  logic       out_wait_q;
  logic       out_moved_q;

  always @(*) begin
    if (rst_ni && vpicked && !vpop) begin
      for (int j = 0; j < PORTS; j++) begin
        if (vout_gnt[j]) begin
          assert (u_alloc.pick_age[j*AGE_W+:AGE_W] == AGE_MAX);
          assert (rank5(3'(j), vout_ptr) < rank5(vin, vout_ptr));
        end
      end
    end
    if (rst_ni && vpicked) assert (vout_gnt != '0);
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rank_q  <= '0;
      out_wait_q  <= 1'b0;
      out_moved_q <= 1'b0;
    end else begin
      out_rank_q  <= rank5(vin, vout_ptr);
      out_wait_q  <= vpicked && !vpop;
      out_moved_q <= vmove;
    end
  end

  always @(*) begin
    if (rst_ni && out_wait_q && out_moved_q) assert (rank5(vin, vout_ptr) < out_rank_q);
  end

  // ---------------------------------------------------------------- picked run
  // While the victim stays picked without moving, each cycle either moves
  // another input through its output, which shrinks its rank there and
  // frees at most one output VC, or takes a free output VC for a
  // speculative head that lost its VC. Twice the rank plus the free output
  // VCs beside its own falls in every such cycle, so a run lasts at most 11.
  localparam int RUN_BOUND = 11;

  logic [3:0] run_q;
  int         free_others;

  always @(*) begin
    free_others = 0;
    for (int ov = 0; ov < IN_VCS; ov++) begin
      if (vout == 3'(ov / VCS) && vvc != 2'(ov % VCS) && !busy_q[ov]) free_others++;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) run_q <= '0;
    else if (vpicked && !vpop && run_q != 4'hF) run_q <= run_q + 1'b1;
    else run_q <= '0;
  end

  always @(*) begin
    if (rst_ni && vpicked) begin
      assert (int'(run_q) + 2 * int'(rank5(vin, vout_ptr)) + free_others <= RUN_BOUND);
      if (!vpop) assert (int'(run_q) < RUN_BOUND);
    end
  end

  // ---------------------------------------------------------------- speculative grants
  // An output grant that moves nothing went to a head that lost its VC in
  // the same cycle. That output VC is taken in the next cycle.
  logic [IN_VCS-1:0] lost_q;

  for (genvar o = 0; o < PORTS; o++) begin : g_spec
    logic [VCS-1:0] lost;

    always @(*) begin
      lost = '0;
      for (int j = 0; j < PORTS; j++) begin
        if (out_gnt[o][j] && !move[o]) lost[u_alloc.pick_vc[j*2+:2]] = 1'b1;
      end
    end

    always @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) lost_q[o*VCS+:VCS] <= '0;
      else lost_q[o*VCS+:VCS] <= lost;
    end

    always @(*) begin
      if (rst_ni && out_gnt[o] != '0 && !move[o]) begin
        for (int j = 0; j < PORTS; j++) begin
          if (out_gnt[o][j]) begin
            assert (!head_active[j*VCS+int'(u_alloc.pick_vc[j*2+:2])]);
            assert (!va_gnt[j*VCS+int'(u_alloc.pick_vc[j*2+:2])]);
          end
        end
      end
    end
  end

  always @(*) begin
    if (rst_ni) assert ((lost_q & ~busy_q) == '0);
  end

endmodule
