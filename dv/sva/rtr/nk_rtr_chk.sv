// ============================================================================
// nk_rtr_chk.sv : router link, credit and wormhole assertions
// ============================================================================

module nk_rtr_chk (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [  4:0] rtr_in_valid_i,
    input logic [714:0] rtr_in_flit_i,
    input logic [  4:0] rtr_in_credit_valid_o,
    input logic [  9:0] rtr_in_credit_vc_o,
    input logic [  4:0] rtr_out_valid_o,
    input logic [714:0] rtr_out_flit_o,
    input logic [  4:0] rtr_out_credit_valid_i,
    input logic [  9:0] rtr_out_credit_vc_i,
    input logic [  4:0] move_i,
    input logic [ 24:0] move_src_i,
    input logic [  9:0] move_vc_i,
    input logic [  4:0] move_last_i
);

  localparam int PORTS = 5;
  localparam int VCS = 4;
  localparam int DEPTH = 4;
  localparam int W = 143;
  localparam int TYPE_LSB = 128;
  localparam int VNET_BIT = 130;
  localparam int VC_BIT = 131;

  localparam logic [1:0] FT_HEAD = 2'd0;
  localparam logic [1:0] FT_SINGLE = 2'd3;
  localparam logic [1:0] FT_TAIL = 2'd2;

  function automatic logic opens(logic [1:0] flit_type, logic open_now);
    return (flit_type == FT_HEAD) || (open_now && flit_type != FT_TAIL && flit_type != FT_SINGLE);
  endfunction

  // ---------------------------------------------------------------- quiet in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      a_reset_quiet :
      assert (rtr_out_valid_o == '0 && rtr_in_credit_valid_o == '0)
      else $error("nk_rtr drives a link while in reset");
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    wire [1:0] in_vc = {rtr_in_flit_i[p*W+VNET_BIT], rtr_in_flit_i[p*W+VC_BIT]};
    wire [1:0] in_type = rtr_in_flit_i[p*W+TYPE_LSB+:2];
    wire [1:0] out_vc = {rtr_out_flit_o[p*W+VNET_BIT], rtr_out_flit_o[p*W+VC_BIT]};
    wire [1:0] out_type = rtr_out_flit_o[p*W+TYPE_LSB+:2];
    wire [2:0] move_src;

    assign move_src = move_src_i[p*PORTS+0] ? 3'd0 : move_src_i[p*PORTS+1] ? 3'd1 :
                      move_src_i[p*PORTS+2] ? 3'd2 : move_src_i[p*PORTS+3] ? 3'd3 : 3'd4;

    a_move_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) move_i[p] |-> $onehot(
        move_src_i[p*PORTS+:PORTS]
    ));
    a_move_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !move_i[p] |-> move_src_i[p*PORTS+:PORTS] == '0);

    for (genvar v = 0; v < VCS; v++) begin : g_vc
      wire  in_flit = rtr_in_valid_i[p] && in_vc == v;
      wire  in_cred = rtr_in_credit_valid_o[p] && rtr_in_credit_vc_o[p*2+:2] == v;
      wire  out_flit = rtr_out_valid_o[p] && out_vc == v;
      wire  out_cred = rtr_out_credit_valid_i[p] && rtr_out_credit_vc_i[p*2+:2] == v;
      wire  moved = move_i[p] && move_vc_i[p*2+:2] == v;
      int   in_held;
      int   out_held;
      logic in_packet;
      logic out_packet;
      int   owner;

      // ---------------------------------------------------------------- credit balance
      // Flits received minus credits returned is what the input buffer holds;
      // flits sent minus credits received is what the next buffer may hold.
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          in_held  <= 0;
          out_held <= 0;
        end else begin
          in_held  <= in_held + int'(in_flit) - int'(in_cred);
          out_held <= out_held + int'(out_flit) - int'(out_cred);
        end
      end

      a_input_no_overflow :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_held + int'(in_flit) - int'(in_cred) <= DEPTH);
      a_input_credit_backed :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_held + int'(in_flit) - int'(in_cred) >= 0);
      a_output_credit_bound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_held + int'(out_flit) - int'(out_cred) <= DEPTH);
      a_output_credit_return :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_held + int'(out_flit) - int'(out_cred) >= 0);

      // ---------------------------------------------------------------- wormhole order
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          in_packet <= 1'b0;
          out_packet <= 1'b0;
          owner <= -1;
        end else begin
          if (in_flit) in_packet <= opens(in_type, in_packet);
          if (out_flit) out_packet <= opens(out_type, out_packet);
          if (moved) owner <= move_last_i[p] ? -1 : int'(move_src);
        end
      end

      a_input_packet_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_flit |-> (in_packet == (in_type != FT_HEAD && in_type != FT_SINGLE)));
      a_output_packet_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        out_flit |-> (out_packet == (out_type != FT_HEAD && out_type != FT_SINGLE)));
      a_output_vc_owner :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        moved && owner >= 0 |-> owner == int'(move_src));
    end
  end

endmodule
