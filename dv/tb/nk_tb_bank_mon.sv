// ============================================================================
// nk_tb_bank_mon.sv : bank trace monitor of one tile memory
// ============================================================================
module nk_tb_bank_mon (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [     3:0] tile_id_i,
    input logic [     7:0] trc_bank_valid_i,
    input logic [ 8*4-1:0] trc_bank_op_i,
    input logic [8*11-1:0] trc_bank_row_i,
    input logic [ 8*4-1:0] trc_bank_hart_i,
    input logic [     7:0] trc_bank_is_hart_i,
    input logic [8*64-1:0] trc_bank_rdata_i,
    input logic [ 8*8-1:0] trc_bank_wmask_i,
    input logic [8*64-1:0] trc_bank_wdata_i,
    input logic [ 8*2-1:0] trc_bank_src_i
);
  import nk_tb_pkg::*;

  int tile;
  assign tile = int'(tile_id_i);

  // ---------------------------------------------------------------- bank log
  // With +bank_log every access is printed with the cycles since reset, so
  // that a measurement can count bank service per window.
  bit              log_on;
  longint unsigned cycle;

  initial log_on = $test$plusargs("bank_log");

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cycle <= 0;
    else cycle <= cycle + 1;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int bank = 0; bank < 8; bank++) begin
        if (trc_bank_valid_i[bank]) begin
          if (log_on)
            $display(
                "nk_tb_bank: %0d %0d %0d %0d %0d %0d %0d %0d",
                cycle,
                tile,
                bank,
                trc_bank_src_i[bank*2+:2],
                trc_bank_op_i[bank*4+:4],
                trc_bank_row_i[bank*11+:11],
                trc_bank_is_hart_i[bank],
                trc_bank_hart_i[bank*4+:4]
            );
          nk_dpi_push_bank(tile, bank, int'(trc_bank_src_i[bank*2+:2]),
                           int'(trc_bank_op_i[bank*4+:4]), int'(trc_bank_row_i[bank*11+:11]),
                           int'(trc_bank_hart_i[bank*4+:4]), int'(trc_bank_is_hart_i[bank]),
                           trc_bank_rdata_i[bank*64+:64], int'(trc_bank_wmask_i[bank*8+:8]),
                           trc_bank_wdata_i[bank*64+:64]);
        end
      end
    end
  end

endmodule
