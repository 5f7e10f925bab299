// ============================================================================
// nk_tb_temp.sv : temperature sensor model
// ============================================================================
module nk_tb_temp (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       req_i,
    output logic       valid_o,
    output logic [7:0] code_o
);
  import nk_tb_pkg::*;

  localparam int DROP_LIMIT = 3;

  // ---------------------------------------------------------------- settings
  // The code is fixed unless +temp_ramp is given, which raises it by one per
  // sample, so that every history entry can be traced to its sample.
  int unsigned delay_min = 1;
  int unsigned delay_max = 12;
  int unsigned first_code = 70;
  bit ramp = 0;

  initial begin
    void'($value$plusargs("temp_delay_min=%d", delay_min));
    void'($value$plusargs("temp_delay_max=%d", delay_max));
    void'($value$plusargs("temp_code=%d", first_code));
    ramp = $test$plusargs("temp_ramp");
    if (delay_max < delay_min) delay_max = delay_min;
    if (delay_min == 0) begin
      $display("nk_tb_temp: the answer delay starts at one cycle");
      monitor_errors++;
    end
  end

  // ---------------------------------------------------------------- answers
  logic req_q;
  logic pending;
  logic answered;
  int unsigned wait_cycles;
  int unsigned since_pulse;
  logic [7:0] next_code;

  int unsigned samples = 0;
  int unsigned errors = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= 1'b0;
      pending     <= 1'b0;
      answered    <= 1'b0;
      valid_o     <= 1'b0;
      code_o      <= '0;
      wait_cycles <= 0;
      since_pulse <= 0;
      next_code   <= 8'(first_code);
    end else begin
      req_q   <= req_i;
      valid_o <= 1'b0;

      // one pulse for each rising edge of the request
      if (req_i && !req_q) begin
        pending     <= 1'b1;
        answered    <= 1'b0;
        wait_cycles <= $urandom_range(delay_max, delay_min) - 1;
      end else if (pending && wait_cycles != 0) begin
        wait_cycles <= wait_cycles - 1;
      end else if (pending) begin
        pending     <= 1'b0;
        answered    <= 1'b1;
        since_pulse <= 0;
        valid_o     <= 1'b1;
        code_o      <= next_code;
        if (ramp) next_code <= next_code + 8'd1;
        samples++;
      end

      // the request is held until the pulse and dropped soon after it
      if (!req_i && req_q && pending) begin
        $display("nk_tb_temp: request dropped before its sample");
        errors++;
        monitor_errors++;
      end
      if (req_i && answered) begin
        since_pulse <= since_pulse + 1;
        if (since_pulse >= DROP_LIMIT) begin
          $display("nk_tb_temp: request still high %0d cycles after its sample", since_pulse + 1);
          errors++;
          monitor_errors++;
          answered <= 1'b0;
        end
      end else if (!req_i) begin
        answered <= 1'b0;
      end
    end
  end

  final $display("nk_tb_temp: %0d samples answered", samples);

endmodule
