// ============================================================================
// nk_rtr_order_chk.sv : router flit order and XY route assertions
// ============================================================================

module nk_rtr_order_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [  2:0] rtr_x_i,
    input logic [  1:0] rtr_y_i,
    input logic [  4:0] rtr_in_valid_i,
    input logic [714:0] rtr_in_flit_i,
    input logic [  4:0] rtr_out_valid_o,
    input logic [714:0] rtr_out_flit_o,
    input logic [  4:0] move_i,
    input logic [ 24:0] move_src_i,
    input logic [  9:0] move_vc_i
);

  localparam int PORTS = 5;
  localparam int VCS = 4;
  localparam int DEPTH = 4;
  localparam int W = 143;
  localparam int TYPE_LSB = 128;
  localparam int VNET_BIT = 130;
  localparam int VC_BIT = 131;
  localparam int DSTX_LSB = 132;
  localparam int DSTY_LSB = 135;
  localparam int FIELDS_W = 132;

  localparam int EAST = 2;
  localparam int SOUTH = 3;
  localparam int NORTH = 1;
  localparam int WEST = 4;
  localparam int LOCAL = 0;

  // ---------------------------------------------------------------- XY route of Section 6.1
  function automatic int xy_port(logic [2:0] dx, logic [1:0] dy, logic [2:0] x, logic [1:0] y);
    logic [2:0] cx;
    cx = (dx < 3'd1) ? 3'd1 : (dx > 3'd4) ? 3'd4 : dx;
    if (cx > x) return EAST;
    if (cx < x) return WEST;
    if (dy > y) return SOUTH;
    if (dy < y) return NORTH;
    if (dx == 3'd5) return EAST;
    if (dx == 3'd0) return WEST;
    return LOCAL;
  endfunction

  // ---------------------------------------------------------------- input queues
  // Payload, type and VC of every flit taken, per input VC, with the output
  // its packet must use
  typedef struct packed {
    logic [FIELDS_W-1:0] fields;
    int                  port;
  } entry_t;

  entry_t queue    [PORTS][VCS] [$];
  int     route    [PORTS][VCS];
  entry_t in_flight[PORTS][  $];
  int     in_delay [PORTS][  $];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < VCS; v++) queue[p][v].delete();
        in_flight[p].delete();
        in_delay[p].delete();
      end
    end else begin
      bit full[PORTS][VCS];

      // A flit that arrives is dropped when its VC was full at the start of
      // the cycle, whatever leaves in the same cycle.
      for (int p = 0; p < PORTS; p++) begin
        for (int v = 0; v < VCS; v++) full[p][v] = queue[p][v].size() >= DEPTH;
      end

      // departures seen two cycles after their switch grant
      for (int o = 0; o < PORTS; o++) begin
        if (in_delay[o].size() != 0 && in_delay[o][0] == 0) begin
          entry_t expected;
          expected = in_flight[o].pop_front();
          void'(in_delay[o].pop_front());
          a_out_present :
          assert (rtr_out_valid_o[o])
          else $error("output %0d: switch grant without a flit two cycles later", o);
          a_out_in_order :
          assert (rtr_out_flit_o[o*W+:FIELDS_W] == expected.fields)
          else $error("output %0d: flit is not the next one of its input VC", o);
          a_out_route :
          assert (o == expected.port)
          else $error("output %0d: flit routed away from its XY port %0d", o, expected.port);
        end else begin
          a_out_granted :
          assert (!rtr_out_valid_o[o])
          else $error("output %0d: flit without a switch grant", o);
        end
        foreach (in_delay[o][k]) in_delay[o][k]--;
      end

      // switch grants take the front of the granted input VC
      for (int o = 0; o < PORTS; o++) begin
        if (move_i[o]) begin
          int src;
          int vc;
          src = 0;
          for (int p = 0; p < PORTS; p++) if (move_src_i[o*PORTS+p]) src = p;
          vc = int'(move_vc_i[o*2+:2]);
          a_move_queued :
          assert (queue[src][vc].size() != 0)
          else $error("output %0d: grant to empty input VC %0d.%0d", o, src, vc);
          if (queue[src][vc].size() != 0) begin
            in_flight[o].push_back(queue[src][vc].pop_front());
            in_delay[o].push_back(1);
          end
        end
      end

      // arrivals
      for (int p = 0; p < PORTS; p++) begin
        if (rtr_in_valid_i[p]) begin
          logic [W-1:0] flit;
          logic [1:0] ftype;
          int vc;
          entry_t item;
          flit  = rtr_in_flit_i[p*W+:W];
          ftype = flit[TYPE_LSB+:2];
          vc    = int'({flit[VNET_BIT], flit[VC_BIT]});
          if (ftype == 2'd0 || ftype == 2'd3)
            route[p][vc] = xy_port(flit[DSTX_LSB+:3], flit[DSTY_LSB+:2], rtr_x_i, rtr_y_i);
          item.fields = flit[FIELDS_W-1:0];
          item.port   = route[p][vc];
          if (!full[p][vc]) queue[p][vc].push_back(item);
        end
      end
    end
  end

endmodule
