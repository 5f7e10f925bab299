// ============================================================================
// nk_axi_chk.sv : invariants of the AXI master
// ============================================================================

module nk_axi_chk #(
    parameter int IDS   = 64,
    parameter int PARTS = 4,
    parameter int BLK_W = 34
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             iss_fire,
    input logic             iss_axi,
    input logic [      1:0] iss_pick,
    input logic [BLK_W-1:0] iss_block,
    input logic [      5:0] pool_id,
    input logic             pool_avail,
    input logic [PARTS-1:0] quota_ok,
    input logic [  IDS-1:0] cam_valid,
    input logic [BLK_W-1:0] cam_block  [IDS],
    input logic [  IDS-1:0] cam_write,
    input logic [  IDS-1:0] id_free,
    input logic             err_valid,
    input logic             err_ready,
    input logic [     52:0] err_payload,
    input logic             iss_write,
    input logic             ar_ready,
    input logic             aw_ready,
    input logic             wq_ready,
    input logic [PARTS-1:0] queue_push,
    input logic [PARTS-1:0] queue_full,
    input logic [      3:0] asm_valid,
    input logic [      3:0] asm_ready
);

  // ---------------------------------------------------------------- issue
  id_from_pool :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iss_fire |-> pool_avail && id_free[pool_id]);
  quota_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_fire |-> quota_ok[iss_pick]);

  // No burst issues while another burst of its 64-byte block is in flight,
  // unless both are reads
  logic [IDS-1:0] cam_match;

  always_comb begin
    for (int i = 0; i < IDS; i++) begin
      cam_match[i] = (cam_block[i] == iss_block) && (iss_write || cam_write[i]);
    end
  end

  block_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iss_axi |-> (cam_valid & cam_match) == '0);

  // ---------------------------------------------------------------- buffers
  ar_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iss_axi && !iss_write |-> ar_ready);
  aw_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    iss_axi && iss_write |-> aw_ready && wq_ready);
  queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_push & queue_full) == '0);
  asm_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (asm_ready & ~asm_valid) == '0);

  // ---------------------------------------------------------------- error report
  err_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    err_valid && !err_ready |=> err_valid && $stable(
      err_payload
  ));

  // ---------------------------------------------------------------- coverage
  cover_exhausted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !pool_avail);
  cover_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) iss_axi && cam_valid != '0);

endmodule
