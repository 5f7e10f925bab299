// ============================================================================
// nk_smem_win_local.v : window check of an address in this tile memory
// ============================================================================

module nk_smem_win_local (
    bounds_i,
    page_i,
    op_i,
    permitted_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  input wire [NK_WINDOWS*NK_LWIN_W-1:0] bounds_i;
  input wire [NK_LWIN_LOW_W-1:0] page_i;
  input wire [NK_OP_W-1:0] op_i;
  output wire permitted_o;

  // ---------------------------------------------------------------- needed permission
  wire                     is_amo = (op_i >= NK_OP_AMOSWAP) && (op_i <= NK_OP_AMOMAXU);
  wire                     need_read = (op_i == NK_OP_READ) || (op_i == NK_OP_LR) || is_amo;
  wire                     need_write = (op_i == NK_OP_WRITE) || (op_i == NK_OP_SC) || is_amo;
  wire                     need_exec = (op_i == NK_OP_FETCH);
  wire                     known_op = need_read || need_write || need_exec;

  // ---------------------------------------------------------------- windows
  reg     [NK_WINDOWS-1:0] hit;
  reg     [ NK_LWIN_W-1:0] bound;
  reg     [ NK_PERM_W-1:0] perm;
  reg                      above_base;
  reg                      below_limit;
  integer                  window;

  always @* begin
    for (window = 0; window < NK_WINDOWS; window = window + 1) begin
      bound = bounds_i[window*NK_LWIN_W+:NK_LWIN_W];
      perm = bound[NK_LWIN_PERM_LSB+:NK_PERM_W];
      above_base = bound[NK_LWIN_BASE_BELOW]
                 || (bound[NK_LWIN_BASE_AT] && (page_i >= bound[NK_LWIN_BASE_LSB+:NK_LWIN_LOW_W]));
      below_limit = bound[NK_LWIN_LIMIT_ABOVE]
                  || (bound[NK_LWIN_LIMIT_AT] && (page_i <= bound[NK_LWIN_LIMIT_LSB+:NK_LWIN_LOW_W]));
      hit[window] = (perm != {NK_PERM_W{1'b0}}) && above_base && below_limit
                  && (!need_read || perm[NK_PERM_R])
                  && (!need_write || perm[NK_PERM_W_BIT])
                  && (!need_exec || perm[NK_PERM_X]);
    end
  end

  assign permitted_o = known_op && (hit != {NK_WINDOWS{1'b0}});

endmodule
