// ============================================================================
// nk_tb_vlsu_mon.sv : request monitor of one nk_vlsu
// ============================================================================
module nk_tb_vlsu_mon (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        vlreq_valid_i,
    input logic        vlreq_ready_i,
    input logic        vlreq_we_i,
    input logic [39:0] vlreq_addr_i,
    input logic [ 3:0] vlreq_count_i,
    input logic        vlreq_fault_i,
    input logic        vrreq_valid_i,
    input logic        vrreq_ready_i,
    input logic [ 3:0] vrreq_op_i,
    input logic [ 2:0] vrreq_size_i,
    input logic [39:0] vrreq_addr_i,
    input logic        vrreq_fault_i
);
  import nk_tb_pkg::*;

  localparam logic [3:0] OP_WRITE = 4'd2;

  int hart;

  initial begin
    hart = path_index($sformatf("%m"));
    if (hart < 0 || hart > 15) begin
      $display("nk_tb_vlsu_mon: no tile index in %m");
      monitor_errors++;
    end
  end

  // The banks report every word of an accepted request; the model needs to
  // know that those accesses are the vector unit's.
  always @(posedge clk_i) begin
    if (rst_ni && vlreq_valid_i && vlreq_ready_i && !vlreq_fault_i) begin
      nk_dpi_push_vreq(hart, longint'(vlreq_addr_i), 8 * int'(vlreq_count_i), int'(vlreq_we_i));
    end
    if (rst_ni && vrreq_valid_i && vrreq_ready_i && !vrreq_fault_i) begin
      nk_dpi_push_vreq(hart, longint'(vrreq_addr_i), 1 << vrreq_size_i,
                       int'(vrreq_op_i == OP_WRITE));
    end
  end

endmodule
