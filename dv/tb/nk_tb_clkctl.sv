// ============================================================================
// nk_tb_clkctl.sv : clock controller model for clk_test_i steps
// ============================================================================
module nk_tb_clkctl (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       step_req_i,
    input  logic [3:0] step_i,
    output logic       step_ack_o,
    output real        test_half_o
);
  import nk_tb_pkg::*;

  localparam real NOMINAL_HALF = 1.25;
  localparam int DROP_LIMIT = 3;

  // ---------------------------------------------------------------- settings
  // Cycles from a request to its acknowledge and from the request's drop to
  // the acknowledge's drop, drawn evenly between the bounds.
  int unsigned ack_min = 1;
  int unsigned ack_max = 8;
  int unsigned drop_min = 1;
  int unsigned drop_max = 4;

  initial begin
    void'($value$plusargs("clk_ack_min=%d", ack_min));
    void'($value$plusargs("clk_ack_max=%d", ack_max));
    void'($value$plusargs("clk_drop_min=%d", drop_min));
    void'($value$plusargs("clk_drop_max=%d", drop_max));
    if (ack_max < ack_min) ack_max = ack_min;
    if (drop_max < drop_min) drop_max = drop_min;
    if (ack_min == 0 || drop_min == 0) begin
      $display("nk_tb_clkctl: acknowledge delays start at one cycle");
      monitor_errors++;
    end
  end

  // Step s runs clk_test_i at (16 + s) / 16 times the nominal 400 MHz.
  function automatic real half_period(logic [3:0] step);
    return NOMINAL_HALF * 16.0 / (16.0 + real'(step));
  endfunction

  // ---------------------------------------------------------------- handshake
  logic [3:0] step_q;
  int unsigned wait_cycles;
  int unsigned since_ack;
  logic req_seen_q;

  // Results for the run's checks.
  int unsigned acks[16];
  int unsigned fast_acks = 0;
  longint unsigned fast_cycles = 0;
  int unsigned errors = 0;

  initial test_half_o = NOMINAL_HALF;

  // The controller is reset with the cluster and starts at the nominal step.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_ack_o <= 1'b0;
      step_q     <= '0;
      test_half_o = NOMINAL_HALF;
      wait_cycles <= 0;
      since_ack   <= 0;
      req_seen_q  <= 1'b0;
    end else begin
      req_seen_q <= step_req_i;
      if (step_q != 0) fast_cycles++;

      if (step_req_i && !step_ack_o) begin
        if (!req_seen_q) wait_cycles <= $urandom_range(ack_max, ack_min) - 1;
        else if (wait_cycles != 0) wait_cycles <= wait_cycles - 1;
        else begin
          step_q <= step_i;
          test_half_o = half_period(step_i);
          step_ack_o <= 1'b1;
          since_ack  <= 0;
          acks[step_i]++;
          if (step_i != 0) fast_acks++;
        end
      end else if (step_req_i && step_ack_o) begin
        since_ack <= since_ack + 1;
        if (since_ack >= DROP_LIMIT) begin
          $display("nk_tb_clkctl: request still high %0d cycles after the acknowledge",
                   since_ack + 1);
          errors++;
          monitor_errors++;
        end
      end else if (!step_req_i && step_ack_o) begin
        if (req_seen_q) wait_cycles <= $urandom_range(drop_max, drop_min) - 1;
        else if (wait_cycles != 0) wait_cycles <= wait_cycles - 1;
        else step_ack_o <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- request rules
  // The port checker holds the step stable until the acknowledge; here the
  // step must also stay put until the request drops.
  always @(posedge clk_i) begin
    if (rst_ni && step_req_i && step_ack_o && step_i != step_q) begin
      $display("nk_tb_clkctl: step changed from %0d to %0d after the acknowledge", step_q, step_i);
      errors++;
      monitor_errors++;
    end
  end

  // ---------------------------------------------------------------- resets inside a visit
  // A reset that falls while clk_test_i is at a fast step lands inside a
  // visit of nk_lhm, which returns to step 0 before it ends one.
  int unsigned resets = 0;
  int unsigned resets_at_fast_step = 0;
  logic released = 1'b0;

  always @(posedge rst_ni) released = 1'b1;

  always @(negedge rst_ni) begin
    if (released) begin
      resets++;
      if (step_q != 0) resets_at_fast_step++;
    end
  end

  final begin
    $display("nk_tb_clkctl: %0d acknowledges at a fast step, %0d at step 0, %0d cycles fast",
             fast_acks, acks[0], fast_cycles);
  end

endmodule
