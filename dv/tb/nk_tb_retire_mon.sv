// ============================================================================
// nk_tb_retire_mon.sv : retire and late-write trace monitor of one hart
// ============================================================================
module nk_tb_retire_mon (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 3:0] hart_id_i,
    input logic        trc_valid_i,
    input logic [63:0] trc_pc_i,
    input logic [31:0] trc_insn_i,
    input logic        trc_trap_i,
    input logic        trc_intr_i,
    input logic [63:0] trc_cause_i,
    input logic [63:0] trc_tval_i,
    input logic        trc_rd_we_i,
    input logic [ 4:0] trc_rd_i,
    input logic [63:0] trc_rd_data_i,
    input logic        trc_rd_late_i,
    input logic        trc_late_valid_i,
    input logic [ 4:0] trc_late_rd_i,
    input logic [63:0] trc_late_data_i
);
  import nk_tb_pkg::*;

  int hart;
  assign hart = int'(hart_id_i);

  // ---------------------------------------------------------------- events to the model
  always @(posedge clk_i) begin
    if (rst_ni && trc_valid_i) begin
      nk_dpi_push_retire(hart, trc_pc_i, trc_insn_i, int'(trc_trap_i), int'(trc_intr_i),
                         trc_cause_i, trc_tval_i, int'(trc_rd_we_i), int'(trc_rd_i), trc_rd_data_i,
                         int'(trc_rd_late_i));
    end
    if (rst_ni && trc_late_valid_i) begin
      nk_dpi_push_late(hart, int'(trc_late_rd_i), trc_late_data_i);
    end
  end

endmodule
