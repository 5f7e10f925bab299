// ============================================================================
// nk_rtr_out.v : router output port, credits and switch traversal
// ============================================================================

module nk_rtr_out (
    clk_i,
    rst_ni,
    credit_valid_i,
    credit_vc_i,
    credit_ok_o,
    vc_free_o,
    va_set_i,
    move_i,
    move_src_i,
    move_vc_i,
    move_last_i,
    switch_flit_i,
    out_valid_o,
    out_flit_o
);

  `include "nk_noc.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire credit_valid_i;
  input wire [NK_VCID_W-1:0] credit_vc_i;
  output wire [NK_VCS-1:0] credit_ok_o;
  output wire [NK_VCS-1:0] vc_free_o;
  input wire [NK_VCS-1:0] va_set_i;
  input wire move_i;
  input wire [NK_RTR_PORTS-1:0] move_src_i;
  input wire [NK_VCID_W-1:0] move_vc_i;
  input wire move_last_i;
  input wire [NK_RTR_PORTS*NK_FLIT_W-1:0] switch_flit_i;
  output wire out_valid_o;
  output wire [NK_FLIT_W-1:0] out_flit_o;

  localparam [NK_CREDIT_W-1:0] CREDIT_INIT = NK_VC_DEPTH;

  // ---------------------------------------------------------------- credits and VC ownership
  // A credit on the link counts in the same cycle, which closes the credit
  // loop in four cycles and lets four flits of buffer carry one VC at full
  // rate.
  genvar v;
  generate
    for (v = 0; v < NK_VCS; v = v + 1) begin : g_vc
      localparam [NK_VCID_W-1:0] VC_ID = v;
      wire credit_in = credit_valid_i && (credit_vc_i == VC_ID);
      wire credit_out = move_i && (move_vc_i == VC_ID);
      reg [NK_CREDIT_W-1:0] out_credit_q;
      reg out_busy_q;

      assign credit_ok_o[v] = (out_credit_q != {NK_CREDIT_W{1'b0}}) || credit_in;
      assign vc_free_o[v]   = !out_busy_q;

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          out_credit_q <= CREDIT_INIT;
          out_busy_q   <= 1'b0;
        end else begin
          if (credit_in && !credit_out) begin
            out_credit_q <= out_credit_q + 1'b1;
          end else if (!credit_in && credit_out) begin
            out_credit_q <= out_credit_q - 1'b1;
          end

          if (credit_out && move_last_i) begin
            out_busy_q <= 1'b0;
          end else if (va_set_i[v]) begin
            out_busy_q <= 1'b1;
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- switch traversal
  reg                    switch_valid_q;
  reg [NK_RTR_PORTS-1:0] switch_src_q;
  reg [   NK_FLIT_W-1:0] switch_flit;
  reg                    out_valid_q;
  reg [   NK_FLIT_W-1:0] out_flit_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_valid_q <= 1'b0;
      switch_src_q   <= {NK_RTR_PORTS{1'b0}};
    end else begin
      switch_valid_q <= move_i;
      switch_src_q   <= move_src_i;
    end
  end

  integer port;
  always @(*) begin
    switch_flit = {NK_FLIT_W{1'b0}};
    for (port = 0; port < NK_RTR_PORTS; port = port + 1) begin
      switch_flit = switch_flit | ({NK_FLIT_W{switch_src_q[port]}} & switch_flit_i[port*NK_FLIT_W+:NK_FLIT_W]);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= switch_valid_q;
    end
  end

  // The flit is qualified by out_valid_q, so the register needs no enable.
  always @(posedge clk_i) begin
    out_flit_q <= switch_flit;
  end

  assign out_valid_o = out_valid_q;
  assign out_flit_o  = out_flit_q;

endmodule
