// ============================================================================
// nk_tb_backdoor.sv : testbench view of one tile's bank RAMs
// ============================================================================
// Bound into nk_smem, so that it also works inside a hierarchical block,
// which the testbench cannot reach by hierarchical names. A bank word is
// split over two 2048x39 macros: bits 38:0 in column 0 and bits 63:39 in
// column 1.
module nk_tb_backdoor (
    input logic       clk_i,
    input logic [3:0] tile_id_i
);
  import nk_tb_pkg::*;

  localparam int BANKS = 8;
  localparam int ROWS = 2048;

`define NK_BD_RAM(B, C) \
  nk_smem.g_bank[B].u_bank.u_ram.g_macro.g_row[0].g_col[C].u_macro.g_2048x39.u_ram.u_model.mem

`define NK_BD_WORD(B) \
  B: return {`NK_BD_RAM(B, 1)[row][24:0], `NK_BD_RAM(B, 0)[row]};

  // ---------------------------------------------------------------- word read
  function automatic logic [63:0] bank_word(int bank, int row);
    case (bank)
      `NK_BD_WORD(0)
      `NK_BD_WORD(1)
      `NK_BD_WORD(2)
      `NK_BD_WORD(3)
      `NK_BD_WORD(4)
      `NK_BD_WORD(5)
      `NK_BD_WORD(6)
      `NK_BD_WORD(7)
      default: return '0;
    endcase
  endfunction

`undef NK_BD_WORD
`undef NK_BD_RAM

  // ---------------------------------------------------------------- dump on request
  // The testbench raises the dump epoch at the end of a run; every tile then
  // hands its whole memory to the model side for the final comparison.
  int unsigned epoch_seen = 0;

  always @(posedge clk_i) begin
    automatic int unsigned epoch = nk_dpi_smem_dump_epoch();
    if (epoch != epoch_seen) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int row = 0; row < ROWS; row++) begin
          nk_dpi_smem_design_word(int'(tile_id_i), bank, row, bank_word(bank, row));
        end
      end
      nk_dpi_smem_dump_done(int'(tile_id_i), epoch);
      epoch_seen = epoch;
    end
  end

endmodule
