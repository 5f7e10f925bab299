// ============================================================================
// nk_tb_backdoor.sv : testbench access to the tile memory banks
// ============================================================================
// Included inside the testbench module. A bank word is split over two
// 2048x39 macros: bits 38:0 in column 0 and bits 63:39 in column 1.

`define NK_BD_RAM(T, B, C) \
  u_dut.g_tile[T].u_tile.u_smem.g_bank[B].u_bank.u_ram.g_macro.g_row[0].g_col[C].u_macro.g_2048x39.u_ram.u_model.mem

`define NK_BD_READ(T, B) \
  (T * 8 + B): value = {`NK_BD_RAM(T, B, 1)[row][24:0], `NK_BD_RAM(T, B, 0)[row]};

`define NK_BD_WRITE(T, B) \
  (T * 8 + B): begin \
    `NK_BD_RAM(T, B, 0)[row] = value[38:0]; \
    `NK_BD_RAM(T, B, 1)[row] = {14'd0, value[63:39]}; \
  end

`define NK_BD_TILE(M, T) \
  `M(T, 0) `M(T, 1) `M(T, 2) `M(T, 3) `M(T, 4) `M(T, 5) `M(T, 6) `M(T, 7)

`define NK_BD_ALL(M) \
  `NK_BD_TILE(M, 0) `NK_BD_TILE(M, 1) `NK_BD_TILE(M, 2) `NK_BD_TILE(M, 3) \
  `NK_BD_TILE(M, 4) `NK_BD_TILE(M, 5) `NK_BD_TILE(M, 6) `NK_BD_TILE(M, 7) \
  `NK_BD_TILE(M, 8) `NK_BD_TILE(M, 9) `NK_BD_TILE(M, 10) `NK_BD_TILE(M, 11) \
  `NK_BD_TILE(M, 12) `NK_BD_TILE(M, 13) `NK_BD_TILE(M, 14) `NK_BD_TILE(M, 15)

// ---------------------------------------------------------------- word read
task automatic nk_tb_backdoor_smem_read(input longint addr, output logic [63:0] value);
  longint offset;
  int     row;
  offset = addr - 64'h10000000;
  row    = int'(offset[16:6]);
  value  = 'x;
  case (int'(offset[20:17]) * 8 + int'(offset[5:3]))
    `NK_BD_ALL(NK_BD_READ)
    default: value = 'x;
  endcase
endtask

// ---------------------------------------------------------------- word write
task automatic nk_tb_backdoor_smem_write(input longint addr, input logic [63:0] value);
  longint offset;
  int     row;
  offset = addr - 64'h10000000;
  row    = int'(offset[16:6]);
  case (int'(offset[20:17]) * 8 + int'(offset[5:3]))
    `NK_BD_ALL(NK_BD_WRITE)
    default: ;
  endcase
endtask

`undef NK_BD_ALL
`undef NK_BD_TILE
`undef NK_BD_WRITE
`undef NK_BD_READ
`undef NK_BD_RAM
