// ============================================================================
// nk_smem_ref_pkg.sv : reference model of the tile memory and tile port
// ============================================================================

package nk_smem_ref_pkg;

  // ---------------------------------------------------------------- geometry
  localparam int BANKS = 8;
  localparam int ROWS = 2048;
  localparam int HARTS = 16;
  localparam int PARTS = 4;
  localparam int WINDOWS = 8;
  localparam int TILE_BYTES = 32'h2_0000;

  localparam logic [39:0] CTRL_BASE = 40'h00_0200_0000;
  localparam logic [39:0] SMEM_BASE = 40'h00_1000_0000;
  localparam logic [39:0] DRAM_BASE = 40'h00_8000_0000;

  // ---------------------------------------------------------------- operations
  localparam int OP_READ = 0;
  localparam int OP_FETCH = 1;
  localparam int OP_WRITE = 2;
  localparam int OP_LR = 3;
  localparam int OP_SC = 4;
  localparam int OP_AMOSWAP = 5;
  localparam int OP_AMOADD = 6;
  localparam int OP_AMOXOR = 7;
  localparam int OP_AMOAND = 8;
  localparam int OP_AMOOR = 9;
  localparam int OP_AMOMIN = 10;
  localparam int OP_AMOMAX = 11;
  localparam int OP_AMOMINU = 12;
  localparam int OP_AMOMAXU = 13;

  localparam int REGION_HOLE = 0;
  localparam int REGION_CTRL = 1;
  localparam int REGION_SMEM = 2;
  localparam int REGION_DRAM = 3;

  // ---------------------------------------------------------------- configuration bus layout
  localparam int CFG_W = 2250;
  localparam int CFG_PART_W = 554;
  localparam int CFG_WIN_W = 59;
  localparam int CFG_WEIGHT = 472;
  localparam int CFG_PORT_RATE = 513;
  localparam int CFG_PORT_BURST = 529;
  localparam int CFG_PORT_ENABLE = 545;
  localparam int CFG_QUOTA = 546;
  localparam int CFG_TILE_PART = 2216;

  typedef struct {
    logic [27:0] base;
    logic [27:0] limit;
    logic [2:0]  perm;
  } window_t;

  function automatic bit is_amo(int op);
    return (op >= OP_AMOSWAP) && (op <= OP_AMOMAXU);
  endfunction

  function automatic bit is_atomic(int op);
    return (op == OP_LR) || (op == OP_SC) || is_amo(op);
  endfunction

  function automatic int region(logic [39:0] addr);
    if ((addr >= CTRL_BASE) && (addr < CTRL_BASE + 40'h1_0000)) return REGION_CTRL;
    if ((addr >= SMEM_BASE) && (addr < SMEM_BASE + 40'h20_0000)) return REGION_SMEM;
    if (addr >= DRAM_BASE) return REGION_DRAM;
    return REGION_HOLE;
  endfunction

  function automatic logic [7:0] size_mask(int size, logic [2:0] offset);
    logic [7:0] ones;
    case (size)
      0: ones = 8'h01;
      1: ones = 8'h03;
      2: ones = 8'h0f;
      default: ones = 8'hff;
    endcase
    return (size >= 3) ? 8'hff : ones << offset;
  endfunction

  // ---------------------------------------------------------------- one word access result
  typedef struct {
    logic [63:0] rsp;
    logic [63:0] old_word;
    logic [63:0] new_word;
    logic [7:0]  wmask;
    bit          sc_failed;
  } word_result_t;

  class smem_ref;
    int             tile;
    window_t        win        [     PARTS] [WINDOWS];
    logic    [ 7:0] weight     [     PARTS];
    int             tile_part  [        16];
    logic    [15:0] port_rate  [     PARTS];
    logic    [15:0] port_burst [     PARTS];
    bit             port_enable[     PARTS];
    logic    [63:0] mem        [BANKS*ROWS];
    bit             res_valid  [     HARTS] [  BANKS];
    int             res_row    [     HARTS] [  BANKS];

    function new(int tile_id);
      tile = tile_id;
      for (int p = 0; p < PARTS; p++) begin
        for (int w = 0; w < WINDOWS; w++) begin
          win[p][w].base  = '0;
          win[p][w].limit = '0;
          win[p][w].perm  = '0;
        end
        weight[p]      = 8'd1;
        port_rate[p]   = '0;
        port_burst[p]  = '0;
        port_enable[p] = 1'b0;
      end
      for (int t = 0; t < 16; t++) tile_part[t] = 0;
      for (int i = 0; i < BANKS * ROWS; i++) mem[i] = '0;
      clear_reservations();
    endfunction

    function void clear_reservations();
      for (int h = 0; h < HARTS; h++) begin
        for (int b = 0; b < BANKS; b++) begin
          res_valid[h][b] = 1'b0;
          res_row[h][b]   = 0;
        end
      end
    endfunction

    function int own_part();
      return tile_part[tile];
    endfunction

    // Configuration bus image, laid out as the partition table section states
    function logic [CFG_W-1:0] cfg_bus();
      logic [CFG_W-1:0] bus;
      int lsb;
      bus = '0;
      for (int p = 0; p < PARTS; p++) begin
        for (int w = 0; w < WINDOWS; w++) begin
          lsb = p * CFG_PART_W + w * CFG_WIN_W;
          bus[lsb+:28]    = win[p][w].base;
          bus[lsb+28+:28] = win[p][w].limit;
          bus[lsb+56+:3]  = win[p][w].perm;
        end
        bus[p*CFG_PART_W+CFG_WEIGHT+:8]      = weight[p];
        bus[p*CFG_PART_W+CFG_PORT_RATE+:16]  = port_rate[p];
        bus[p*CFG_PART_W+CFG_PORT_BURST+:16] = port_burst[p];
        bus[p*CFG_PART_W+CFG_PORT_ENABLE]    = port_enable[p];
        bus[p*CFG_PART_W+CFG_QUOTA+:7]       = 7'd16;
      end
      for (int t = 0; t < 16; t++) bus[CFG_TILE_PART+2*t+:2] = tile_part[t][1:0];
      return bus;
    endfunction

    // ---------------------------------------------------------------- checks
    function bit permitted(int part, logic [39:0] addr, int op);
      logic [27:0] page;
      bit need_r, need_w, need_x;
      page   = addr[39:12];
      need_r = (op == OP_READ) || (op == OP_LR) || is_amo(op);
      need_w = (op == OP_WRITE) || (op == OP_SC) || is_amo(op);
      need_x = (op == OP_FETCH);
      if (!(need_r || need_w || need_x)) return 1'b0;
      for (int w = 0; w < WINDOWS; w++) begin
        if (win[part][w].perm == 3'b000) continue;
        if (page < win[part][w].base || page > win[part][w].limit) continue;
        if (need_r && !win[part][w].perm[0]) continue;
        if (need_w && !win[part][w].perm[1]) continue;
        if (need_x && !win[part][w].perm[2]) continue;
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit is_local(logic [39:0] addr);
      return (region(addr) == REGION_SMEM) && (int'(addr[20:17]) == tile);
    endfunction

    function bit core_fault(int op, int size, logic [39:0] addr);
      bit known;
      known = (op == OP_READ) || (op == OP_WRITE) || is_atomic(op);
      if (!known) return 1'b1;
      if (region(addr) == REGION_HOLE) return 1'b1;
      if (is_atomic(op) && region(addr) != REGION_SMEM) return 1'b1;
      return !permitted(own_part(), addr, op);
    endfunction

    function bit refill_fault(logic [39:0] addr);
      int r;
      r = region(addr);
      if (r == REGION_HOLE || r == REGION_CTRL) return 1'b1;
      return !permitted(own_part(), addr, OP_FETCH);
    endfunction

    function bit vlocal_fault(bit we, logic [39:0] addr, int count);
      logic [39:0] last;
      int op;
      op   = we ? OP_WRITE : OP_READ;
      last = addr + 40'(8 * count) - 40'd8;
      if (count < 1 || count > 8) return 1'b1;
      if (!is_local(addr) || !is_local(last)) return 1'b1;
      return !(permitted(own_part(), addr, op) && permitted(own_part(), last, op));
    endfunction

    function bit vremote_fault(int op, logic [39:0] addr);
      int r;
      r = region(addr);
      if (op != OP_READ && op != OP_WRITE) return 1'b1;
      if (r == REGION_HOLE || r == REGION_CTRL) return 1'b1;
      return !permitted(own_part(), addr, op);
    endfunction

    function bit home_blocked(int part, int op, int size, logic [39:0] addr);
      if (!is_local(addr)) return 1'b1;
      if (is_atomic(op) && size != 2 && size != 3) return 1'b1;
      return !permitted(part, addr, op);
    endfunction

    // ---------------------------------------------------------------- atomics
    function logic [63:0] amo_result(int op, logic [63:0] old, logic [63:0] arg, bit narrow,
                                     bit upper);
      logic [31:0] a32, b32, r32;
      logic [63:0] r64;
      if (narrow) begin
        a32 = upper ? old[63:32] : old[31:0];
        b32 = upper ? arg[63:32] : arg[31:0];
        case (op)
          OP_AMOSWAP: r32 = b32;
          OP_AMOADD:  r32 = a32 + b32;
          OP_AMOXOR:  r32 = a32 ^ b32;
          OP_AMOAND:  r32 = a32 & b32;
          OP_AMOOR:   r32 = a32 | b32;
          OP_AMOMIN:  r32 = ($signed(a32) < $signed(b32)) ? a32 : b32;
          OP_AMOMAX:  r32 = ($signed(a32) > $signed(b32)) ? a32 : b32;
          OP_AMOMINU: r32 = (a32 < b32) ? a32 : b32;
          default:    r32 = (a32 > b32) ? a32 : b32;
        endcase
        return upper ? {r32, old[31:0]} : {old[63:32], r32};
      end
      case (op)
        OP_AMOSWAP: r64 = arg;
        OP_AMOADD:  r64 = old + arg;
        OP_AMOXOR:  r64 = old ^ arg;
        OP_AMOAND:  r64 = old & arg;
        OP_AMOOR:   r64 = old | arg;
        OP_AMOMIN:  r64 = ($signed(old) < $signed(arg)) ? old : arg;
        OP_AMOMAX:  r64 = ($signed(old) > $signed(arg)) ? old : arg;
        OP_AMOMINU: r64 = (old < arg) ? old : arg;
        default:    r64 = (old > arg) ? old : arg;
      endcase
      return r64;
    endfunction

    function logic [63:0] merge(logic [63:0] old, logic [63:0] data, logic [7:0] mask);
      logic [63:0] result;
      for (int i = 0; i < 8; i++) result[8*i+:8] = mask[i] ? data[8*i+:8] : old[8*i+:8];
      return result;
    endfunction

    function void clear_word(int bank, int row);
      for (int h = 0; h < HARTS; h++) begin
        if (res_valid[h][bank] && res_row[h][bank] == row) res_valid[h][bank] = 1'b0;
      end
    endfunction

    // One access of one word, performed atomically in grant order
    function word_result_t access (int bank, int row, int op, logic [7:0] mask, logic [63:0] wdata,
                                   int hart, bit is_hart);
      word_result_t result;
      logic [63:0] old;
      bit success;
      old              = mem[row*BANKS+bank];
      result.rsp       = old;
      result.old_word  = old;
      result.new_word  = old;
      result.wmask     = 8'h00;
      result.sc_failed = 1'b0;
      case (op)
        OP_READ, OP_FETCH: ;
        OP_LR: begin
          if (is_hart) begin
            res_valid[hart][bank] = 1'b1;
            res_row[hart][bank]   = row;
          end
        end
        OP_WRITE: begin
          result.rsp = '0;
          result.new_word = merge(old, wdata, mask);
          result.wmask = mask;
          if (mask == 8'hff) result.old_word = '0;
          clear_word(bank, row);
        end
        OP_SC: begin
          success = is_hart && res_valid[hart][bank] && (res_row[hart][bank] == row);
          if (is_hart) res_valid[hart][bank] = 1'b0;
          result.sc_failed = !success;
          result.rsp = {63'd0, !success};
          if (success) begin
            result.new_word = merge(old, wdata, mask);
            result.wmask = mask;
            clear_word(bank, row);
          end
        end
        default: begin
          result.new_word = merge(old, amo_result(op, old, wdata, mask != 8'hff, mask[4]), mask);
          result.wmask = mask;
          clear_word(bank, row);
        end
      endcase
      mem[row*BANKS+bank] = result.new_word;
      return result;
    endfunction

    function logic [63:0] peek(int bank, int row);
      return mem[row*BANKS+bank];
    endfunction

  endclass

endpackage
