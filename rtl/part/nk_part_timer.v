// ============================================================================
// nk_part_timer.v : mtime, prescaler, mtimecmp and msip per hart
// ============================================================================

module nk_part_timer (
    clk_i,
    rst_ni,
    prescale_i,
    mtime_we_i,
    mtime_hi_i,
    mtime_data_i,
    mtime_strb_i,
    cmp_we_i,
    cmp_hart_i,
    cmp_half_i,
    cmp_data_i,
    msip_we_i,
    msip_hart_i,
    msip_data_i,
    mtime_o,
    mtimecmp_o,
    msip_o,
    mtip_o
);

  `include "nk_addr.vh"

  localparam TIME_W = 64;

  input wire clk_i;
  input wire rst_ni;
  input wire [31:0] prescale_i;
  input wire mtime_we_i;
  input wire mtime_hi_i;
  input wire [31:0] mtime_data_i;
  input wire [3:0] mtime_strb_i;
  input wire cmp_we_i;
  input wire [NK_HART_W-1:0] cmp_hart_i;
  input wire [1:0] cmp_half_i;
  input wire [TIME_W-1:0] cmp_data_i;
  input wire msip_we_i;
  input wire [NK_HART_W-1:0] msip_hart_i;
  input wire msip_data_i;
  output wire [TIME_W-1:0] mtime_o;
  output wire [NK_HARTS*TIME_W-1:0] mtimecmp_o;
  output wire [NK_HARTS-1:0] msip_o;
  output wire [NK_HARTS-1:0] mtip_o;

  reg  [        31:0] presc_q;
  reg  [  TIME_W-1:0] mtime_q;
  reg  [  TIME_W-1:0] mtime_d;
  reg  [  TIME_W-1:0] cmp_q   [0:NK_HARTS-1];
  reg  [NK_HARTS-1:0] msip_q;
  reg  [NK_HARTS-1:0] mtip_q;
  wire                tick;

  // ---------------------------------------------------------------- mtime
  assign tick = presc_q >= prescale_i;

  always @(*) begin : mtime_next
    integer b;
    mtime_d = mtime_q + {{(TIME_W - 1) {1'b0}}, tick};
    for (b = 0; b < 4; b = b + 1) begin
      if (mtime_we_i && mtime_strb_i[b]) begin
        mtime_d[{mtime_hi_i, b[1:0], 3'b000}+:8] = mtime_data_i[b*8+:8];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presc_q <= 32'd0;
      mtime_q <= {TIME_W{1'b0}};
    end else begin
      presc_q <= tick ? 32'd0 : presc_q + 32'd1;
      mtime_q <= mtime_d;
    end
  end

  // ---------------------------------------------------------------- compare and software interrupt
  always @(posedge clk_i or negedge rst_ni) begin : compare_regs
    integer h;
    if (!rst_ni) begin
      msip_q <= {NK_HARTS{1'b0}};
      mtip_q <= {NK_HARTS{1'b0}};
      for (h = 0; h < NK_HARTS; h = h + 1) begin
        cmp_q[h] <= {TIME_W{1'b1}};
      end
    end else begin
      for (h = 0; h < NK_HARTS; h = h + 1) begin
        mtip_q[h] <= mtime_q >= cmp_q[h];
        if (cmp_we_i && cmp_hart_i == h[NK_HART_W-1:0]) begin
          if (cmp_half_i[0]) begin
            cmp_q[h][31:0] <= cmp_data_i[31:0];
          end
          if (cmp_half_i[1]) begin
            cmp_q[h][63:32] <= cmp_data_i[63:32];
          end
        end
      end
      if (msip_we_i) begin
        msip_q[msip_hart_i] <= msip_data_i;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NK_HARTS; g = g + 1) begin : g_cmp
      assign mtimecmp_o[g*TIME_W+:TIME_W] = cmp_q[g];
    end
  endgenerate

  assign mtime_o = mtime_q;
  assign msip_o  = msip_q;
  assign mtip_o  = mtip_q;

endmodule
