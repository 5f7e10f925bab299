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

  wire [64*REGS-1:0] file;

  assign file[63:0] = 64'd0;

  // ---------------------------------------------------------------- write ports
  // Each register has its own clock gate, so a flip-flop needs no hold
  // path. The scoreboard keeps the two ports on different registers. The
  // registers hold data only and are not reset; start-up code writes every
  // one.
  genvar g;
  generate
    for (g = 1; g < REGS; g = g + 1) begin : g_reg
      wire wb_hit = wb_we_i && (wb_rd_i == g);
      wire late_hit = late_we_i && (late_rd_i == g);
      wire reg_clk;
      reg [63:0] value_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (wb_hit || late_hit),
          .clk_o(reg_clk)
      );

      always @(posedge reg_clk) begin
        value_q <= wb_hit ? wb_data_i : late_data_i;
      end

      assign file[64*g+:64] = value_q;
    end
  endgenerate

  // ---------------------------------------------------------------- read ports with write-through
  always @(*) begin
    if (rs1_i == 5'd0) begin
      rs1_data_o = 64'd0;
    end else if (wb_we_i && (wb_rd_i == rs1_i)) begin
      rs1_data_o = wb_data_i;
    end else if (late_we_i && (late_rd_i == rs1_i)) begin
      rs1_data_o = late_data_i;
    end else begin
      rs1_data_o = file[64*rs1_i+:64];
    end

    if (rs2_i == 5'd0) begin
      rs2_data_o = 64'd0;
    end else if (wb_we_i && (wb_rd_i == rs2_i)) begin
      rs2_data_o = wb_data_i;
    end else if (late_we_i && (late_rd_i == rs2_i)) begin
      rs2_data_o = late_data_i;
    end else begin
      rs2_data_o = file[64*rs2_i+:64];
    end
  end

endmodule
