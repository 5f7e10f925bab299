// ============================================================================
// nk_part_barrier.v : barrier groups with member masks
// ============================================================================

module nk_part_barrier (
    clk_i,
    rst_ni,
    mask_we_i,
    mask_group_i,
    mask_data_i,
    mask_strb_i,
    arrive_i,
    arrive_group_i,
    arrive_hart_i,
    mask_o,
    event_o
);

  `include "nk_addr.vh"
  `include "nk_cfg.vh"

  localparam GROUP_W = 3;

  input wire clk_i;
  input wire rst_ni;
  input wire mask_we_i;
  input wire [GROUP_W-1:0] mask_group_i;
  input wire [NK_HARTS-1:0] mask_data_i;
  input wire [1:0] mask_strb_i;
  input wire arrive_i;
  input wire [GROUP_W-1:0] arrive_group_i;
  input wire [NK_HART_W-1:0] arrive_hart_i;
  output wire [NK_BARRIERS*NK_HARTS-1:0] mask_o;
  output wire [NK_HARTS-1:0] event_o;

  reg [   NK_HARTS-1:0] mask_q   [0:NK_BARRIERS-1];
  reg [   NK_HARTS-1:0] arrived_q[0:NK_BARRIERS-1];
  reg [   NK_HARTS-1:0] event_q;
  reg [   NK_HARTS-1:0] event_d;
  reg [NK_BARRIERS-1:0] complete;

  always @(*) begin : completion
    integer g;
    event_d = {NK_HARTS{1'b0}};
    for (g = 0; g < NK_BARRIERS; g = g + 1) begin
      complete[g] = (mask_q[g] != {NK_HARTS{1'b0}}) && (arrived_q[g] == mask_q[g]);
      if (complete[g]) begin
        event_d = event_d | mask_q[g];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : barrier_regs
    integer g;
    if (!rst_ni) begin
      event_q <= {NK_HARTS{1'b0}};
      for (g = 0; g < NK_BARRIERS; g = g + 1) begin
        mask_q[g]    <= {NK_HARTS{1'b0}};
        arrived_q[g] <= {NK_HARTS{1'b0}};
      end
    end else begin
      event_q <= event_d;
      for (g = 0; g < NK_BARRIERS; g = g + 1) begin
        if (mask_we_i && mask_group_i == g[GROUP_W-1:0]) begin
          if (mask_strb_i[0]) begin
            mask_q[g][7:0] <= mask_data_i[7:0];
          end
          if (mask_strb_i[1]) begin
            mask_q[g][15:8] <= mask_data_i[15:8];
          end
          arrived_q[g] <= {NK_HARTS{1'b0}};
        end else if (complete[g]) begin
          arrived_q[g] <= {NK_HARTS{1'b0}};
        end else if (arrive_i && arrive_group_i == g[GROUP_W-1:0]) begin
          arrived_q[g][arrive_hart_i] <= 1'b1;
        end
      end
    end
  end

  genvar m;
  generate
    for (m = 0; m < NK_BARRIERS; m = m + 1) begin : g_mask
      assign mask_o[m*NK_HARTS+:NK_HARTS] = mask_q[m];
    end
  endgenerate

  assign event_o = event_q;

endmodule
