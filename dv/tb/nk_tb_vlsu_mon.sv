// ============================================================================
// nk_tb_vlsu_mon.sv : request monitor of one nk_vlsu
// ============================================================================
module nk_tb_vlsu_mon (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [ 3:0] tile_id_i,
    input logic        vlreq_valid_i,
    input logic        vlreq_ready_i,
    input logic        vlreq_we_i,
    input logic [39:0] vlreq_addr_i,
    input logic [ 3:0] vlreq_count_i,
    input logic [63:0] vlreq_mask_i,
    input logic        vlreq_fault_i,
    input logic        vrreq_valid_i,
    input logic        vrreq_ready_i,
    input logic [ 3:0] vrreq_op_i,
    input logic [ 2:0] vrreq_size_i,
    input logic [39:0] vrreq_addr_i,
    input logic [63:0] vrreq_mask_i,
    input logic        vrreq_fault_i
);
  import nk_tb_pkg::*;

  localparam logic [3:0] OP_WRITE = 4'd2;

  // The hart of a tile has the tile's number.
  int hart;
  assign hart = int'(tile_id_i);

  // ---------------------------------------------------------------- words the banks will report
  // Every word of an accepted read is accessed. A written word whose byte
  // mask is zero is not accessed and has no bank trace entry, so it is not
  // announced to the model.
  always @(posedge clk_i) begin
    if (rst_ni && vlreq_valid_i && vlreq_ready_i && !vlreq_fault_i) begin
      for (int k = 0; k < int'(vlreq_count_i); k++) begin
        if (!vlreq_we_i || vlreq_mask_i[8*k+:8] != 8'h00)
          nk_dpi_push_vreq(hart, longint'(vlreq_addr_i) + 8 * k, 8, int'(vlreq_we_i));
      end
    end
    if (rst_ni && vrreq_valid_i && vrreq_ready_i && !vrreq_fault_i) begin
      automatic bit write = vrreq_op_i == OP_WRITE;
      automatic longint first = longint'(vrreq_addr_i) & ~longint'(7);
      automatic longint last = longint'(vrreq_addr_i) + (longint'(1) << vrreq_size_i) - 1;
      for (longint word = first; word <= last; word += 8) begin
        if (!write || vrreq_mask_i[8*int'(word[5:3])+:8] != 8'h00)
          nk_dpi_push_vreq(hart, word, 8, int'(write));
      end
    end
  end

endmodule
