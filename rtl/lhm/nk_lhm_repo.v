// ============================================================================
// nk_lhm_repo.v : pattern repository RAM and its port arbitration
// ============================================================================

module nk_lhm_repo (
    clk_i,
    rst_ni,
    sq_re_i,
    sq_addr_i,
    rdata_o,
    cf_valid_i,
    cf_write_i,
    cf_addr_i,
    cf_wdata_i,
    cf_ready_o
);

  `include "nk_lhm.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire sq_re_i;
  input wire [NK_LHM_PADDR_W-1:0] sq_addr_i;
  output wire [63:0] rdata_o;
  input wire cf_valid_i;
  input wire cf_write_i;
  input wire [NK_LHM_PADDR_W-1:0] cf_addr_i;
  input wire [63:0] cf_wdata_i;
  output reg cf_ready_o;

  // ---------------------------------------------------------------- port
  // The sequencer owns the port; a register access takes a free cycle and
  // is answered in the next one, with read data.
  wire cf_go = cf_valid_i && !sq_re_i && !cf_ready_o;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cf_ready_o <= 1'b0;
    end else begin
      cf_ready_o <= cf_go;
    end
  end

  nk_ram_sp #(
      .DEPTH(NK_LHM_REPO_WORDS),
      .WIDTH(64)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (sq_re_i || cf_go),
      .we_i   (cf_go && cf_write_i),
      .addr_i (sq_re_i ? sq_addr_i : cf_addr_i),
      .wdata_i(cf_wdata_i),
      .rdata_o(rdata_o)
  );

endmodule
