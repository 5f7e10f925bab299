// ============================================================================
// nk_win_check.v : partition window permission check
// ============================================================================

module nk_win_check (
    cfg_part_i,
    addr_i,
    op_i,
    permitted_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  input wire [NK_CFG_PART_W-1:0] cfg_part_i;
  input wire [NK_PADDR_W-1:0] addr_i;
  input wire [NK_OP_W-1:0] op_i;
  output wire permitted_o;

  // ---------------------------------------------------------------- needed permission
  wire is_amo = (op_i >= NK_OP_AMOSWAP) && (op_i <= NK_OP_AMOMAXU);
  wire need_read = (op_i == NK_OP_READ) || (op_i == NK_OP_LR) || is_amo;
  wire need_write = (op_i == NK_OP_WRITE) || (op_i == NK_OP_SC) || is_amo;
  wire need_exec = (op_i == NK_OP_FETCH);
  wire known_op = need_read || need_write || need_exec;

  wire [NK_PAGE_W-1:0] page = addr_i[NK_PADDR_W-1:NK_PAGE_LSB];
  wire unused_offset = &{1'b0, addr_i[NK_PAGE_LSB-1:0]};

  // ---------------------------------------------------------------- windows
  reg [NK_WINDOWS-1:0] hit;
  reg [NK_PAGE_W-1:0] base;
  reg [NK_PAGE_W-1:0] limit;
  reg [NK_PERM_W-1:0] perm;
  integer window;

  always @* begin
    for (window = 0; window < NK_WINDOWS; window = window + 1) begin
      base = cfg_part_i[NK_CFG_P_WIN_LSB+window*NK_CFG_WIN_W+NK_WIN_BASE_LSB+:NK_PAGE_W];
      limit = cfg_part_i[NK_CFG_P_WIN_LSB+window*NK_CFG_WIN_W+NK_WIN_LIMIT_LSB+:NK_PAGE_W];
      perm = cfg_part_i[NK_CFG_P_WIN_LSB+window*NK_CFG_WIN_W+NK_WIN_PERM_LSB+:NK_PERM_W];
      hit[window] = (perm != {NK_PERM_W{1'b0}})
                  && (page >= base) && (page <= limit)
                  && (!need_read || perm[NK_PERM_R])
                  && (!need_write || perm[NK_PERM_W_BIT])
                  && (!need_exec || perm[NK_PERM_X]);
    end
  end

  assign permitted_o = known_op && (hit != {NK_WINDOWS{1'b0}});

endmodule
