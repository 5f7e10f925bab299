// ============================================================================
// nk_xlane_skid.v : lane array port with a registered ready
// ============================================================================

module nk_xlane_skid (
    clk_i,
    rst_ni,
    open_i,
    in_valid_i,
    in_ready_o,
    in_data_i,
    out_valid_o,
    out_ready_i,
    out_data_o,
    full_o
);

  parameter WIDTH = 8;
  // With PASS at 0 a transfer always waits one cycle in the output
  // register, so no path runs from the port to the lanes.
  parameter PASS = 1;

  input wire clk_i;
  input wire rst_ni;
  input wire open_i;
  input wire in_valid_i;
  output wire in_ready_o;
  input wire [WIDTH-1:0] in_data_i;
  output wire out_valid_o;
  input wire out_ready_i;
  output wire [WIDTH-1:0] out_data_o;
  output wire full_o;

  reg ready_q;
  wire take = in_valid_i && ready_q;

  generate
    if (PASS != 0) begin : g_pass
      reg full_q;
      reg [WIDTH-1:0] data_q;

      // ------------------------------------------------------------ control
      // A transfer passes straight through when the lanes take it.
      // Otherwise it waits in the register, and the ready flip-flop stays
      // low until the register has gone out, so ready never follows the
      // lanes in its cycle.
      wire full_next = full_q ? !out_ready_i : (take && !out_ready_i);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ready_q <= 1'b0;
          full_q  <= 1'b0;
        end else begin
          ready_q <= !full_next && open_i;
          full_q  <= full_next;
        end
      end

      // ------------------------------------------------------------ data
      wire data_clk;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (take && !out_ready_i),
          .clk_o(data_clk)
      );

      always @(posedge data_clk) begin
        data_q <= in_data_i;
      end

      assign out_valid_o = full_q || take;
      assign out_data_o  = full_q ? data_q : in_data_i;
      assign full_o      = full_q;
    end else begin : g_reg
      reg out_full_q;
      reg wait_full_q;
      reg [WIDTH-1:0] out_data_q;
      reg [WIDTH-1:0] wait_data_q;

      // ------------------------------------------------------------ control
      // The output register feeds the lanes and a second register waits
      // behind it. The ready flip-flop is set while the second register is
      // empty, so the port keeps one transfer a cycle moving.
      wire leave = out_full_q && out_ready_i;
      wire out_from_port = take && (!out_full_q || (leave && !wait_full_q));
      wire out_from_wait = leave && wait_full_q;
      wire wait_load = take && !out_from_port;
      wire wait_full_next = wait_full_q ? !leave : wait_load;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ready_q     <= 1'b0;
          out_full_q  <= 1'b0;
          wait_full_q <= 1'b0;
        end else begin
          ready_q     <= !wait_full_next && open_i;
          out_full_q  <= take || wait_full_q || (out_full_q && !leave);
          wait_full_q <= wait_full_next;
        end
      end

      // ------------------------------------------------------------ data
      wire out_clk;
      wire wait_clk;

      nk_clk_gate u_out_gate (
          .clk_i(clk_i),
          .en_i (out_from_port || out_from_wait),
          .clk_o(out_clk)
      );

      nk_clk_gate u_wait_gate (
          .clk_i(clk_i),
          .en_i (wait_load),
          .clk_o(wait_clk)
      );

      always @(posedge out_clk) begin
        out_data_q <= out_from_wait ? wait_data_q : in_data_i;
      end

      always @(posedge wait_clk) begin
        wait_data_q <= in_data_i;
      end

      assign out_valid_o = out_full_q;
      assign out_data_o  = out_data_q;
      assign full_o      = out_full_q || wait_full_q;
    end
  endgenerate

  assign in_ready_o = ready_q;

endmodule
