// ============================================================================
// nk_lane_queue_chk.sv : checks on lane operand, uop and write queues
// ============================================================================

// Operand read queue: no overflow, no pop of missing data, grants only on request.
module nk_lane_rdq_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic full_o,
    input logic pop_i,
    input logic head_valid_o,
    input logic req_o,
    input logic gnt_i,
    input logic empty_o
);

  a_rdq_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o))
  else $error("operand queue pushed while full");

  a_rdq_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("operand queue popped without data");

  a_rdq_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt_i |-> req_o)
  else $error("bank grant without a request");

  a_rdq_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o |-> !head_valid_o)
  else $error("empty operand queue shows data");

endmodule

// Micro-operation FIFO: no overflow or underflow.
module nk_lane_fifo_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic pop_i,
    input logic full_o,
    input logic empty_o
);

  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o))
  else $error("FIFO pushed while full");

  a_fifo_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o))
  else $error("FIFO popped while empty");

endmodule

// Write-back queue: the unit reserves an entry before it fires, so a push
// never finds the queue full.
module nk_lane_wrq_chk #(
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [CNT_W-1:0] count_o,
    input logic             done_o
);

  a_wrq_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> (int'(count_o) < DEPTH))
  else $error("write-back queue pushed while full");

  a_wrq_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_o) <= DEPTH)
  else $error("write-back queue count out of range");

  a_wrq_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o || $past(count_o) != 0)
  else $error("done without a queued entry");

endmodule

// Load write queue with merge: no overflow, and a merge read only for a held entry.
module nk_lane_lsw_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic full_o,
    input logic empty_o,
    input logic rreq_o,
    input logic rgnt_i,
    input logic wreq_o
);

  a_lsw_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o))
  else $error("load write queue pushed while full");

  a_lsw_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rgnt_i |-> rreq_o)
  else $error("merge read granted without a request");

  a_lsw_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o |-> !(rreq_o || wreq_o))
  else $error("empty load write queue requests a bank");

endmodule
