// ============================================================================
// nk_vseq_issue_chk.sv : slot and done FIFO assertions
// ============================================================================

module nk_vseq_issue_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       alu_valid_o,
    input logic       alu_ready_i,
    input logic       mac_valid_o,
    input logic       mac_ready_i,
    input logic       xl_valid_o,
    input logic       xl_ready_i,
    input logic       alu_done_i,
    input logic       mac_done_i,
    input logic       xl_done_i,
    input logic [1:0] lx_done_i,
    input logic [7:0] valid_q,
    input logic [7:0] issued_q,
    input logic [1:0] mem_exec_q,
    input logic       tail_go,
    input logic [2:0] tail_slot,
    input logic       head_valid_i,
    input logic       alloc,
    input logic       sr_valid_o,
    input logic [9:0] lx_prog_i,
    input logic [9:0] lx_avail_o,
    input logic [9:0] mem_words
);

  localparam int DF_DEPTH = 8;

  // Every micro-operation in flight is done within its own latency, the
  // longest being a SEW-64 divide (64 quotient steps behind the ALU's
  // seven-cycle pipeline, under 80 cycles), after at most one lane test that
  // it waits behind (64 cycles, interface Section 13.8). Verdicts change only
  // with a done or an allocation, so work that sees neither for longer has
  // stopped for good.
  localparam int STALL_LIMIT = 256;

  // ---------------------------------------------------------------- done FIFOs
  // Micro-operations accepted by a port minus its dones is what the done
  // FIFO of that port holds.
  int open_alu;
  int open_mac;
  int open_xl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_alu <= 0;
      open_mac <= 0;
      open_xl  <= 0;
    end else begin
      open_alu <= open_alu + int'(alu_valid_o && alu_ready_i) - int'(alu_done_i);
      open_mac <= open_mac + int'(mac_valid_o && mac_ready_i) - int'(mac_done_i);
      open_xl  <= open_xl + int'(xl_valid_o && xl_ready_i) - int'(xl_done_i);
    end
  end

  a_alu_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alu_done_i |-> open_alu > 0);
  a_mac_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mac_done_i |-> open_mac > 0);
  a_xl_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xl_done_i |-> open_xl > 0);
  a_alu_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_alu <= DF_DEPTH);
  a_mac_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_mac <= DF_DEPTH);
  a_xl_fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_xl <= DF_DEPTH);

  // ---------------------------------------------------------------- slots
  a_tail_from_reduction_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tail_go |-> tail_slot < 3'd2 && valid_q[tail_slot] && !issued_q[tail_slot]);
  a_memory_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lx_done_i & ~mem_exec_q) == 2'b00);
  a_memory_slots_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mem_exec_q & ~valid_q[7:6]) == 2'b00);

  // ---------------------------------------------------------------- progress
  // Work is an instruction at the queue head or in a lane slot, an open
  // link included, since its reshuffle holds a cross-lane slot. The count
  // starts again while a memory slot waits on nk_vlsu or memory rather than
  // on the scoreboard, and while a scalar result waits for the core, because
  // those latencies are not the sequencer's.
  logic [9:0] prog_q;
  logic [1:0] mem_waits;
  logic       moved;
  logic       counts;
  int         stall;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      mem_waits[k] = valid_q[6+k] && !(mem_exec_q[k] && (lx_prog_i[5*k+:5] == lx_avail_o[5*k+:5]) &&
                                       (lx_avail_o[5*k+:5] < mem_words[5*k+:5]));
    end
  end

  assign moved = alu_done_i || mac_done_i || xl_done_i || (lx_done_i != 2'b00) || alloc ||
      (lx_prog_i != prog_q);
  assign counts = (head_valid_i || (valid_q[5:0] != 6'd0)) && (mem_waits == 2'b00) && !sr_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_q <= '0;
      stall  <= 0;
    end else begin
      prog_q <= lx_prog_i;
      stall  <= (moved || !counts) ? 0 : stall + 1;
    end
  end

  a_issue_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stall < STALL_LIMIT)
  else $error("nk_vseq: nothing done or allocated for %0d cycles, slots %b", stall, valid_q);

endmodule
