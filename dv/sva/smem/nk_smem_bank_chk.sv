// ============================================================================
// nk_smem_bank_chk.sv : bank pipeline hazard and port checks
// ============================================================================

module nk_smem_bank_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        g_valid_i,
    input logic [10:0] g_row_i,
    input logic        busy_o,
    input logic        hold_valid_o,
    input logic [10:0] hold_row_o,
    input logic        w_we_q,
    input logic        m_valid_q,
    input logic        m_rmw_q,
    input logic [10:0] m_row_q,
    input logic [10:0] w_row_q
);

  // ---------------------------------------------------------------- single port
  a_port_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(g_valid_i && busy_o))
  else $error("bank granted while its write back owns the port");

  // ---------------------------------------------------------------- same-word hold
  a_hold_modify :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(g_valid_i && hold_valid_o && (g_row_i == hold_row_o)))
  else $error("word granted while a read-modify-write of it is in the modify stage");

  a_rmw_writes_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m_valid_q && m_rmw_q) |=> (!w_we_q || (w_row_q == $past(
      m_row_q
  ))))
  else $error("write back row differs from the modify stage row");

  a_write_back_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_we_q |-> $past(m_valid_q && m_rmw_q))
  else $error("write back without a read-modify-write before it");

endmodule
