// ============================================================================
// nk_lane_stage.v : ALU pipeline stage register
// ============================================================================

module nk_lane_stage (
    clk_i,
    rst_ni,
    valid_i,
    ctrl_i,
    data_i,
    valid_o,
    ctrl_o,
    data_o
);

  parameter CTRL_W = 1;
  parameter DATA_W = 1;

  input wire clk_i;
  input wire rst_ni;
  input wire valid_i;
  input wire [CTRL_W-1:0] ctrl_i;
  input wire [DATA_W-1:0] data_i;
  output reg valid_o;
  output reg [CTRL_W-1:0] ctrl_o;
  output reg [DATA_W-1:0] data_o;

  // ---------------------------------------------------------------- control
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      ctrl_o  <= {CTRL_W{1'b0}};
    end else begin
      valid_o <= valid_i;
      if (valid_i) begin
        ctrl_o <= ctrl_i;
      end
    end
  end

  // ---------------------------------------------------------------- data
  // Data registers sit behind one clock gate and are not reset.
  wire clk_data;

  nk_clk_gate u_gate (
      .clk_i(clk_i),
      .en_i (valid_i),
      .clk_o(clk_data)
  );

  always @(posedge clk_data) begin
    data_o <= data_i;
  end

endmodule
