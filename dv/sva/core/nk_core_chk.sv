// ============================================================================
// nk_core_chk.sv : core port handshake and hold assertions
// ============================================================================

module nk_core_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        hold_i,
    input logic        held_o,
    input logic        icache_inv_i,
    input logic        dreq_valid_o,
    input logic        dreq_ready_i,
    input logic [ 3:0] dreq_op_o,
    input logic [ 2:0] dreq_size_o,
    input logic [39:0] dreq_addr_o,
    input logic [63:0] dreq_wdata_o,
    input logic [ 1:0] dreq_id_o,
    input logic        ireq_valid_o,
    input logic        ireq_ready_i,
    input logic [39:0] ireq_addr_o,
    input logic        vd_valid_o,
    input logic        vd_ready_i,
    input logic [31:0] vd_insn_o,
    input logic [63:0] vd_rs1_o,
    input logic [63:0] vd_rs2_o,
    input logic        vc_valid_o,
    input logic        vc_ready_i,
    input logic [11:0] vc_addr_o,
    input logic [ 1:0] vc_op_o,
    input logic [63:0] vc_operand_o,
    input logic        vr_valid_i,
    input logic        vr_ready_o,
    input logic [ 4:0] vr_rd_i,
    input logic [63:0] vr_data_i,
    input logic        trc_valid_o,
    input logic        trc_trap_o,
    input logic        trc_rd_we_o,
    input logic        trc_rd_late_o,
    input logic        ex_valid_q,
    input logic [ 1:0] ex_src1_q,
    input logic [ 1:0] ex_src2_q,
    input logic        ex_slow_use
);

  localparam logic [3:0] OP_WRITE = 4'd2;

  // ---------------------------------------------------------------- quiet in reset
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      a_reset_quiet :
      assert (!dreq_valid_o && !ireq_valid_o && !vd_valid_o && !vc_valid_o && !trc_valid_o)
      else $error("nk_core drives a request while in reset");
    end
  end

  // ---------------------------------------------------------------- data port
  a_dreq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_valid_o && !dreq_ready_i |=> dreq_valid_o);
  a_dreq_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dreq_valid_o && !dreq_ready_i |=> $stable(
      dreq_op_o
  ) && $stable(
      dreq_size_o
  ) && $stable(
      dreq_addr_o
  ) && $stable(
      dreq_wdata_o
  ) && (dreq_op_o == OP_WRITE || $stable(
      dreq_id_o
  )));
  a_dreq_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dreq_valid_o |-> (dreq_addr_o & ((40'd1 << dreq_size_o) - 40'd1)) == 40'd0);

  // ---------------------------------------------------------------- refill port
  a_ireq_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ireq_valid_o && !ireq_ready_i |=> ireq_valid_o && $stable(
      ireq_addr_o
  ));
  a_ireq_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ireq_valid_o |-> ireq_addr_o[5:0] == 6'd0);

  // ---------------------------------------------------------------- vector dispatch and CSRs
  a_vd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vd_valid_o && !vd_ready_i |=>
      vd_valid_o && $stable(
      vd_insn_o
  ) && $stable(
      vd_rs1_o
  ) && $stable(
      vd_rs2_o
  ));
  a_vc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vc_valid_o && !vc_ready_i |=>
      vc_valid_o && $stable(
      vc_addr_o
  ) && $stable(
      vc_op_o
  ) && $stable(
      vc_operand_o
  ));
  a_vd_vc_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(vd_valid_o && vc_valid_o));

  // The scalar result channel is driven by nk_vseq; this checks the rule the
  // core depends on.
  a_vr_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    vr_valid_i && !vr_ready_o |=> vr_valid_i && $stable(
      vr_rd_i
  ) && $stable(
      vr_data_i
  ));

  // ---------------------------------------------------------------- partition hold
  // A request shown while hold is high must have been shown before hold rose.
  a_hold_no_new_dreq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i && $past(
      hold_i
  ) && dreq_valid_o |-> $past(
      dreq_valid_o && !dreq_ready_i
  ));
  a_hold_no_new_ireq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i && $past(
      hold_i
  ) && ireq_valid_o |-> $past(
      ireq_valid_o && !ireq_ready_i
  ));
  a_held_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_o |-> !dreq_valid_o && !ireq_valid_o);

  // ---------------------------------------------------------------- refetch after invalidate
  // Every line is invalid after icache_inv_i, and instructions fetched before
  // it are fetched again unless they have sent a request. Only two of those
  // can retire without a refill: the one at WB and one in MEM whose request
  // was taken in the cycle of the invalidate.
  int unsigned inv_retired;
  bit          inv_watch;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_watch   <= 1'b0;
      inv_retired <= 0;
    end else if (icache_inv_i) begin
      inv_watch   <= 1'b1;
      inv_retired <= 0;
    end else if (inv_watch) begin
      if (ireq_valid_o && ireq_ready_i) begin
        inv_watch <= 1'b0;
      end else if (trc_valid_o && !trc_trap_o) begin
        inv_retired <= inv_retired + 1;
        a_inv_refetch :
        assert (inv_retired < 2)
        else $error("nk_core retired a third instruction after an invalidate without a refill");
      end
    end
  end

  // ---------------------------------------------------------------- trace
  a_trace_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (trc_rd_we_o || trc_rd_late_o) |-> trc_valid_o && !trc_trap_o);
  a_trace_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(trc_rd_we_o && trc_rd_late_o));

  // ---------------------------------------------------------------- operand sources
  // Branches, JALR, MUL and DIV read operands without the load return path.
  localparam logic [1:0] SRC_LD = 2'd3;

  a_slow_no_load_src :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ex_valid_q && ex_slow_use |-> ex_src1_q != SRC_LD && ex_src2_q != SRC_LD);

endmodule
