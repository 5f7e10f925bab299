// ============================================================================
// nk_core_regfile.v : integer register file, two writes, two reads
// ============================================================================

module nk_core_regfile (
    clk_i,
    rs1_i,
    rs2_i,
    rs1_data_o,
    rs2_data_o,
    wb_we_i,
    wb_rd_i,
    wb_data_i,
    late_we_i,
    late_rd_i,
    late_data_i
);

  localparam REGS = 32;

  input wire clk_i;
  input wire [4:0] rs1_i;
  input wire [4:0] rs2_i;
  output reg [63:0] rs1_data_o;
  output reg [63:0] rs2_data_o;
  input wire wb_we_i;
  input wire [4:0] wb_rd_i;
  input wire [63:0] wb_data_i;
  input wire late_we_i;
  input wire [4:0] late_rd_i;
  input wire [63:0] late_data_i;

  reg [63:0] regs_q[1:REGS-1];

  integer r;

  // ---------------------------------------------------------------- write ports
  // The scoreboard keeps the two ports on different registers. The registers
  // hold data only and are not reset; start-up code writes every one.
  always @(posedge clk_i) begin
    for (r = 1; r < REGS; r = r + 1) begin
      if (wb_we_i && (wb_rd_i == r[4:0])) begin
        regs_q[r] <= wb_data_i;
      end else if (late_we_i && (late_rd_i == r[4:0])) begin
        regs_q[r] <= late_data_i;
      end
    end
  end

  // ---------------------------------------------------------------- read ports with write-through
  always @(*) begin
    if (rs1_i == 5'd0) begin
      rs1_data_o = 64'd0;
    end else if (wb_we_i && (wb_rd_i == rs1_i)) begin
      rs1_data_o = wb_data_i;
    end else if (late_we_i && (late_rd_i == rs1_i)) begin
      rs1_data_o = late_data_i;
    end else begin
      rs1_data_o = regs_q[rs1_i];
    end

    if (rs2_i == 5'd0) begin
      rs2_data_o = 64'd0;
    end else if (wb_we_i && (wb_rd_i == rs2_i)) begin
      rs2_data_o = wb_data_i;
    end else if (late_we_i && (late_rd_i == rs2_i)) begin
      rs2_data_o = late_data_i;
    end else begin
      rs2_data_o = regs_q[rs2_i];
    end
  end

endmodule
