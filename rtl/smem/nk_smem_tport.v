// ============================================================================
// nk_smem_tport.v : tile port checks, routing, regulator and responses
// ============================================================================

module nk_smem_tport (
    clk_i,
    rst_ni,
    run_i,
    tile_id_i,
    cfg_own_i,
    own_bounds_i,
    dreq_valid_i,
    dreq_ready_o,
    dreq_op_i,
    dreq_size_i,
    dreq_addr_i,
    dreq_wdata_i,
    dreq_id_i,
    dreq_check_i,
    dreq_fault_o,
    drsp_valid_o,
    drsp_store_o,
    drsp_id_o,
    drsp_data_o,
    drsp_err_o,
    dgrant_o,
    dgrant_id_o,
    ireq_valid_i,
    ireq_ready_o,
    ireq_addr_i,
    ireq_fault_o,
    irsp_valid_o,
    irsp_beat_o,
    irsp_data_o,
    irsp_err_o,
    vlreq_valid_i,
    vlreq_ready_o,
    vlreq_we_i,
    vlreq_addr_i,
    vlreq_count_i,
    vlreq_mask_i,
    vlreq_wdata_i,
    vlreq_tag_i,
    vlreq_fault_o,
    vlrsp_valid_o,
    vlrsp_data_o,
    vlgrant_o,
    vlgrant_tag_o,
    vrreq_valid_i,
    vrreq_ready_o,
    vrreq_op_i,
    vrreq_size_i,
    vrreq_addr_i,
    vrreq_mask_i,
    vrreq_wdata_i,
    vrreq_id_i,
    vrreq_fault_o,
    vrrsp_valid_o,
    vrrsp_id_o,
    vrrsp_store_o,
    vrrsp_beat_o,
    vrrsp_last_o,
    vrrsp_data_o,
    vrrsp_err_o,
    tpreq_valid_o,
    tpreq_ready_i,
    tpreq_src_o,
    tpreq_id_o,
    tpreq_op_o,
    tpreq_size_o,
    tpreq_addr_o,
    tpreq_mask_o,
    tpreq_wdata_o,
    tprsp_valid_i,
    tprsp_ready_o,
    tprsp_src_i,
    tprsp_id_i,
    tprsp_store_i,
    tprsp_beat_i,
    tprsp_last_i,
    tprsp_data_i,
    tprsp_err_i,
    src_valid_o,
    src_want_o,
    src_row_o,
    src_cost_o,
    src_op_o,
    src_mask_o,
    src_wdata_o,
    grant_i,
    bank_rsp_i,
    idle_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam SRCS = 3;
  localparam COST_W = 5;
  localparam COUNT_W = 4;
  localparam BEAT_W = 2;
  localparam BEAT_DW = 128;
  localparam TOKEN_W = NK_BURST_W + NK_RATE_FRAC + 2;

  input wire clk_i;
  input wire rst_ni;
  input wire run_i;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_CFG_PART_W-1:0] cfg_own_i;
  input wire [NK_WINDOWS*NK_LWIN_W-1:0] own_bounds_i;

  input wire dreq_valid_i;
  output wire dreq_ready_o;
  input wire [NK_OP_W-1:0] dreq_op_i;
  input wire [NK_SIZE_W-1:0] dreq_size_i;
  input wire [NK_PADDR_W-1:0] dreq_addr_i;
  input wire [NK_WORD_W-1:0] dreq_wdata_i;
  input wire [NK_LOAD_ID_W-1:0] dreq_id_i;
  input wire dreq_check_i;
  output wire dreq_fault_o;
  output wire drsp_valid_o;
  output wire drsp_store_o;
  output wire [NK_LOAD_ID_W-1:0] drsp_id_o;
  output wire [NK_WORD_W-1:0] drsp_data_o;
  output wire drsp_err_o;
  output wire dgrant_o;
  output wire [NK_LOAD_ID_W-1:0] dgrant_id_o;

  input wire ireq_valid_i;
  output wire ireq_ready_o;
  input wire [NK_PADDR_W-1:0] ireq_addr_i;
  output wire ireq_fault_o;
  output wire irsp_valid_o;
  output wire [BEAT_W-1:0] irsp_beat_o;
  output wire [BEAT_DW-1:0] irsp_data_o;
  output wire irsp_err_o;

  input wire vlreq_valid_i;
  output wire vlreq_ready_o;
  input wire vlreq_we_i;
  input wire [NK_PADDR_W-1:0] vlreq_addr_i;
  input wire [COUNT_W-1:0] vlreq_count_i;
  input wire [NK_BLOCK_BYTES-1:0] vlreq_mask_i;
  input wire [NK_BLOCK_W-1:0] vlreq_wdata_i;
  input wire [NK_VL_TAG_W-1:0] vlreq_tag_i;
  output wire vlreq_fault_o;
  output wire vlrsp_valid_o;
  output wire [NK_BLOCK_W-1:0] vlrsp_data_o;
  output wire vlgrant_o;
  output wire [NK_VL_TAG_W-1:0] vlgrant_tag_o;

  input wire vrreq_valid_i;
  output wire vrreq_ready_o;
  input wire [NK_OP_W-1:0] vrreq_op_i;
  input wire [NK_SIZE_W-1:0] vrreq_size_i;
  input wire [NK_PADDR_W-1:0] vrreq_addr_i;
  input wire [NK_BLOCK_BYTES-1:0] vrreq_mask_i;
  input wire [NK_BLOCK_W-1:0] vrreq_wdata_i;
  input wire [NK_VLSU_ID_W-1:0] vrreq_id_i;
  output wire vrreq_fault_o;
  output wire vrrsp_valid_o;
  output wire [NK_VLSU_ID_W-1:0] vrrsp_id_o;
  output wire vrrsp_store_o;
  output wire [BEAT_W-1:0] vrrsp_beat_o;
  output wire vrrsp_last_o;
  output wire [BEAT_DW-1:0] vrrsp_data_o;
  output wire vrrsp_err_o;

  output wire tpreq_valid_o;
  input wire tpreq_ready_i;
  output wire [NK_SRC_W-1:0] tpreq_src_o;
  output wire [NK_TAG_W-1:0] tpreq_id_o;
  output wire [NK_OP_W-1:0] tpreq_op_o;
  output wire [NK_SIZE_W-1:0] tpreq_size_o;
  output wire [NK_PADDR_W-1:0] tpreq_addr_o;
  output wire [NK_BLOCK_BYTES-1:0] tpreq_mask_o;
  output wire [NK_BLOCK_W-1:0] tpreq_wdata_o;
  input wire tprsp_valid_i;
  output wire tprsp_ready_o;
  input wire [NK_SRC_W-1:0] tprsp_src_i;
  input wire [NK_TAG_W-1:0] tprsp_id_i;
  input wire tprsp_store_i;
  input wire [BEAT_W-1:0] tprsp_beat_i;
  input wire tprsp_last_i;
  input wire [BEAT_DW-1:0] tprsp_data_i;
  input wire tprsp_err_i;

  output wire [SRCS-1:0] src_valid_o;
  output wire [SRCS*NK_BANKS-1:0] src_want_o;
  output wire [SRCS*NK_BANKS*NK_ROW_W-1:0] src_row_o;
  output wire [SRCS*COST_W-1:0] src_cost_o;
  output wire [SRCS*NK_OP_W-1:0] src_op_o;
  output wire [SRCS*NK_BANKS*NK_WORD_BYTES-1:0] src_mask_o;
  output wire [SRCS*NK_BANKS*NK_WORD_W-1:0] src_wdata_o;
  input wire [SRCS-1:0] grant_i;
  input wire [NK_BANKS*NK_WORD_W-1:0] bank_rsp_i;
  output wire idle_o;

  // ---------------------------------------------------------------- address map
  function automatic is_ctrl;
    input [NK_PADDR_W-1:NK_CTRL_SIZE_LOG] addr;
    is_ctrl = (addr == NK_CTRL_BASE[NK_PADDR_W-1:NK_CTRL_SIZE_LOG]);
  endfunction

  function automatic is_smem;
    input [NK_PADDR_W-1:NK_SMEM_SIZE_LOG] addr;
    is_smem = (addr == NK_SMEM_BASE[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]);
  endfunction

  function automatic is_dram;
    input [NK_PADDR_W-1:0] addr;
    is_dram = (addr >= NK_DRAM_BASE);
  endfunction

  function automatic [NK_WORD_BYTES-1:0] byte_mask;
    input [NK_SIZE_W-1:0] size;
    input [2:0] offset;
    case (size)
      NK_SZ_1: byte_mask = 8'h01 << offset;
      NK_SZ_2: byte_mask = 8'h03 << offset;
      NK_SZ_4: byte_mask = 8'h0f << offset;
      default: byte_mask = 8'hff;
    endcase
  endfunction

  // ---------------------------------------------------------------- core decode
  wire d_smem = is_smem(dreq_addr_i[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]);
  wire d_local = d_smem && (dreq_addr_i[NK_SMEM_SIZE_LOG-1:NK_TILE_MEM_LOG] == tile_id_i);
  wire d_mapped = is_ctrl(
      dreq_addr_i[NK_PADDR_W-1:NK_CTRL_SIZE_LOG]
  ) || d_smem || is_dram(
      dreq_addr_i
  );
  wire d_atomic = (dreq_op_i == NK_OP_LR) || (dreq_op_i == NK_OP_SC)
                || ((dreq_op_i >= NK_OP_AMOSWAP) && (dreq_op_i <= NK_OP_AMOMAXU));
  wire d_permitted;
  wire [NK_WORD_BYTES-1:0] d_mask = byte_mask(dreq_size_i, dreq_addr_i[2:0]);
  wire d_rmw = d_atomic || ((dreq_op_i == NK_OP_WRITE) && (d_mask != 8'hff));
  wire [COST_W-1:0] d_cost = d_rmw ? 5'd2 : 5'd1;

  // ---------------------------------------------------------------- refill decode
  wire i_smem = is_smem(ireq_addr_i[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]);
  wire i_local = i_smem && (ireq_addr_i[NK_SMEM_SIZE_LOG-1:NK_TILE_MEM_LOG] == tile_id_i);
  wire i_mapped = i_smem || is_dram(ireq_addr_i);
  wire i_permitted;

  // ---------------------------------------------------------------- vector local decode
  // A request of at most eight words ends in its first page or the next.
  // Both pages are checked at once and the carry of the word offset picks
  // the result, which keeps the add off the window compares.
  localparam PAGE_WORD_W = NK_PAGE_LSB - NK_ROW_LSB;
  wire [NK_LWIN_LOW_W-1:0] vl_page = vlreq_addr_i[NK_PAGE_LSB+:NK_LWIN_LOW_W];
  wire [NK_LWIN_LOW_W-1:0] vl_page_next = vl_page + 1'b1;
  wire [2:0] vl_span = vlreq_count_i[2:0] - 3'd1;
  wire [3:0] vl_word_end = {1'b0, vlreq_addr_i[NK_BANK_LSB+:NK_BANK_W]} + {1'b0, vl_span};
  wire vl_cross = (&vlreq_addr_i[NK_ROW_LSB+:PAGE_WORD_W]) && vl_word_end[3];
  wire vl_first_local = is_smem(
      vlreq_addr_i[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]
  ) && (vlreq_addr_i[NK_SMEM_SIZE_LOG-1:NK_TILE_MEM_LOG] == tile_id_i);
  wire vl_last_local = vl_first_local && !(vl_cross && (&vl_page));
  wire [NK_OP_W-1:0] vl_op = vlreq_we_i ? NK_OP_WRITE : NK_OP_READ;
  wire [NK_ROW_W-1:0] vl_row_after = vlreq_addr_i[NK_ROW_LSB+:NK_ROW_W] + 1'b1;
  wire vl_first_permitted;
  wire vl_next_permitted;
  wire vl_last_permitted = !vl_cross || vl_next_permitted;

  wire [NK_BANK_W-1:0] vl_bank = vlreq_addr_i[NK_BANK_LSB+:NK_BANK_W];
  reg [NK_BANKS-1:0] vl_want;
  reg [NK_BANKS*NK_WORD_BYTES-1:0] vl_masks;
  reg [NK_BANKS*NK_WORD_W-1:0] vl_words;
  reg [COST_W-1:0] vl_cost;
  reg [COST_W-1:0] vl_words_used;
  reg [NK_BANK_W-1:0] vl_word_index;
  reg [NK_WORD_BYTES-1:0] vl_word_mask;

  always @* begin : vector_map
    integer bank;
    vl_want       = {NK_BANKS{1'b0}};
    vl_masks      = {(NK_BANKS * NK_WORD_BYTES) {1'b0}};
    vl_words      = {(NK_BANKS * NK_WORD_W) {1'b0}};
    vl_cost       = {COST_W{1'b0}};
    vl_words_used = {COST_W{1'b0}};
    for (bank = 0; bank < NK_BANKS; bank = bank + 1) begin
      vl_word_index = bank[NK_BANK_W-1:0] - vl_bank;
      vl_word_mask = vlreq_mask_i[vl_word_index*NK_WORD_BYTES+:NK_WORD_BYTES];
      // A written word with no enabled byte is not accessed at all
      vl_want[bank] = ({1'b0, vl_word_index} < vlreq_count_i)
                    && (!vlreq_we_i || (vl_word_mask != {NK_WORD_BYTES{1'b0}}));
      vl_masks[bank*NK_WORD_BYTES+:NK_WORD_BYTES] = vl_word_mask;
      vl_words[bank*NK_WORD_W+:NK_WORD_W] = vlreq_wdata_i[vl_word_index*NK_WORD_W+:NK_WORD_W];
      if (vl_want[bank]) begin
        vl_words_used = vl_words_used + 1'b1;
        vl_cost = vl_cost + ((vlreq_we_i && (vl_word_mask != {NK_WORD_BYTES{1'b1}})) ? 5'd2 : 5'd1);
      end
    end
  end

  // ---------------------------------------------------------------- vector remote decode
  wire vr_mapped = is_smem(vrreq_addr_i[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]) || is_dram(vrreq_addr_i);
  wire vr_permitted;

  // ---------------------------------------------------------------- window checks
  nk_win_check u_win_core (
      .cfg_part_i (cfg_own_i),
      .addr_i     (dreq_addr_i),
      .op_i       (dreq_op_i),
      .permitted_o(d_permitted)
  );

  // The refill and remote vector requests share one check. Each is checked
  // once, in a cycle in which the other does not need the check, and its
  // outcome is kept until the handshake.
  wire i_check;
  wire vr_check;
  wire shared_permitted;

  nk_win_check u_win_shared (
      .cfg_part_i (cfg_own_i),
      .addr_i     (i_check ? ireq_addr_i : vrreq_addr_i),
      .op_i       (i_check ? NK_OP_FETCH : vrreq_op_i),
      .permitted_o(shared_permitted)
  );

  assign i_permitted  = shared_permitted;
  assign vr_permitted = shared_permitted;

  // A local vector request may cross a page, so both pages are checked,
  // against the windows reduced to this tile memory.
  nk_smem_win_local u_win_vl_first (
      .bounds_i   (own_bounds_i),
      .page_i     (vlreq_addr_i[NK_PAGE_LSB+:NK_LWIN_LOW_W]),
      .op_i       (vl_op),
      .permitted_o(vl_first_permitted)
  );

  nk_smem_win_local u_win_vl_next (
      .bounds_i   (own_bounds_i),
      .page_i     (vl_page_next),
      .op_i       (vl_op),
      .permitted_o(vl_next_permitted)
  );

  // ---------------------------------------------------------------- faults
  wire d_known = (dreq_op_i == NK_OP_READ) || (dreq_op_i == NK_OP_WRITE) || d_atomic;
  wire d_fault = !d_known || !d_mapped || (d_atomic && !d_smem) || !d_permitted;
  wire i_fault = !i_mapped || !i_permitted;
  wire vl_fault = !vl_first_local || !vl_last_local || !vl_first_permitted || !vl_last_permitted
                || (vlreq_count_i == {COUNT_W{1'b0}}) || (vlreq_count_i > NK_BLOCK_WORDS);
  wire vr_known = (vrreq_op_i == NK_OP_READ) || (vrreq_op_i == NK_OP_WRITE);
  wire vr_fault = !vr_known || !vr_mapped || !vr_permitted;

  // ---------------------------------------------------------------- request registers
  // The core and nk_vlsu local requests are taken into a register and
  // compete for the banks from there, so no ready depends on the address
  // of the request it answers. Refill and remote vector requests are held
  // by their requester until the handshake, so only their decode is
  // registered, and the handshake comes at the earliest one cycle after the
  // request appears.
  wire d_leave;
  wire vl_leave;

  wire d_take = dreq_valid_i && dreq_ready_o && !d_fault && !dreq_check_i;
  wire vl_take = vlreq_valid_i && vlreq_ready_o && !vl_fault;

  reg d_full_q;
  reg d_local_q;
  reg [NK_OP_W-1:0] d_op_q;
  reg [NK_SIZE_W-1:0] d_size_q;
  reg [NK_PADDR_W-1:0] d_addr_q;
  reg [NK_LOAD_ID_W-1:0] d_id_q;
  reg [NK_WORD_BYTES-1:0] d_mask_q;
  reg [COST_W-1:0] d_cost_q;
  reg [NK_WORD_W-1:0] d_wdata_q;

  reg vl_full_q;
  reg vl_older_q;
  reg vl_we_q;
  reg [NK_BANKS-1:0] vl_want_q;
  reg [NK_BANK_W-1:0] vl_bank_q;
  reg [NK_ROW_W-1:0] vl_row_q;
  reg [NK_ROW_W-1:0] vl_row_next_q;
  reg [COST_W-1:0] vl_cost_q;
  reg [COST_W-1:0] vl_used_q;
  reg [NK_BANKS*NK_WORD_BYTES-1:0] vl_masks_q;
  reg [NK_BANKS*NK_WORD_W-1:0] vl_words_q;
  reg [NK_VL_TAG_W-1:0] vl_tag_q;

  reg vl_ready_q;
  reg vl_skid_full_q;
  reg vl_skid_older_q;
  reg vl_skid_we_q;
  reg [NK_BANKS-1:0] vl_skid_want_q;
  reg [NK_BANK_W-1:0] vl_skid_bank_q;
  reg [NK_ROW_W-1:0] vl_skid_row_q;
  reg [NK_ROW_W-1:0] vl_skid_row_next_q;
  reg [COST_W-1:0] vl_skid_cost_q;
  reg [COST_W-1:0] vl_skid_used_q;
  reg [NK_BANKS*NK_WORD_BYTES-1:0] vl_skid_masks_q;
  reg [NK_BANKS*NK_WORD_W-1:0] vl_skid_words_q;
  reg [NK_VL_TAG_W-1:0] vl_skid_tag_q;

  reg i_seen_q;
  reg i_fault_q;
  reg i_local_q;
  reg [NK_ROW_W-1:0] i_row_q;
  reg vr_seen_q;
  reg vr_fault_q;

  assign i_check  = ireq_valid_i && !i_seen_q;
  assign vr_check = vrreq_valid_i && !vr_seen_q && !i_check;

  // The vector local port keeps a second register behind the first, and its
  // ready is a flip-flop that is set while that second register is empty.
  // A request taken while the first register stays full waits there, so the
  // port keeps one request a cycle with no path from the grant to its ready.
  wire vl_main_from_port = vl_take && (!vl_full_q || (vl_leave && !vl_skid_full_q));
  wire vl_main_from_skid = vl_leave && vl_skid_full_q;
  wire vl_main_load = vl_main_from_port || vl_main_from_skid;
  wire vl_skid_load = vl_take && !vl_main_from_port;
  wire vl_skid_full_next = vl_skid_full_q ? !vl_leave : vl_skid_load;

  // Take order against the core register. A vector entry is older than the
  // core request it waits beside when it was taken first or in the same
  // cycle. With no core request held, every entry counts as older.
  wire d_stays = d_full_q && !d_leave;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_full_q        <= 1'b0;
      vl_full_q       <= 1'b0;
      vl_older_q      <= 1'b1;
      vl_ready_q      <= 1'b0;
      vl_skid_full_q  <= 1'b0;
      vl_skid_older_q <= 1'b1;
      i_seen_q        <= 1'b0;
      i_fault_q       <= 1'b0;
      i_local_q       <= 1'b0;
      i_row_q         <= {NK_ROW_W{1'b0}};
      vr_seen_q       <= 1'b0;
      vr_fault_q      <= 1'b0;
    end else begin
      d_full_q <= d_take || d_stays;

      vl_full_q <= vl_take || vl_skid_full_q || (vl_full_q && !vl_leave);
      vl_skid_full_q <= vl_skid_full_next;
      vl_ready_q <= !vl_skid_full_next;

      if (!d_stays) begin
        vl_older_q      <= 1'b1;
        vl_skid_older_q <= 1'b1;
      end else begin
        if (vl_main_from_skid) begin
          vl_older_q <= vl_skid_older_q;
        end else if (vl_main_from_port) begin
          vl_older_q <= 1'b0;
        end
        if (vl_skid_load) begin
          vl_skid_older_q <= 1'b0;
        end
      end

      i_seen_q <= i_check || (i_seen_q && !ireq_ready_o);
      if (i_check) begin
        i_fault_q <= i_fault;
        i_local_q <= i_local;
        i_row_q   <= ireq_addr_i[NK_ROW_LSB+:NK_ROW_W];
      end
      vr_seen_q <= vr_check || (vr_seen_q && !vrreq_ready_o);
      if (vr_check) begin
        vr_fault_q <= vr_fault;
      end
    end
  end

  // Every field of a request register is loaded through a clock gate rather
  // than an enable per bit, which keeps the grant that frees the register
  // off the load of each field.
  wire d_data_clk;
  wire vl_data_clk;

  nk_clk_gate u_gate_core (
      .clk_i(clk_i),
      .en_i (d_take),
      .clk_o(d_data_clk)
  );

  nk_clk_gate u_gate_vector (
      .clk_i(clk_i),
      .en_i (vl_main_load),
      .clk_o(vl_data_clk)
  );

  wire vl_skid_clk;

  nk_clk_gate u_gate_skid (
      .clk_i(clk_i),
      .en_i (vl_skid_load),
      .clk_o(vl_skid_clk)
  );

  always @(posedge d_data_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      d_local_q <= 1'b0;
      d_op_q    <= NK_OP_READ;
      d_size_q  <= {NK_SIZE_W{1'b0}};
      d_addr_q  <= {NK_PADDR_W{1'b0}};
      d_id_q    <= {NK_LOAD_ID_W{1'b0}};
      d_mask_q  <= {NK_WORD_BYTES{1'b0}};
      d_cost_q  <= {COST_W{1'b0}};
    end else begin
      d_local_q <= d_local;
      d_op_q    <= dreq_op_i;
      d_size_q  <= dreq_size_i;
      d_addr_q  <= dreq_addr_i;
      d_id_q    <= dreq_id_i;
      d_mask_q  <= d_mask;
      d_cost_q  <= d_cost;
    end
  end

  always @(posedge d_data_clk) begin
    d_wdata_q <= dreq_wdata_i;
  end

  // A request moves up from the second register only while no new one can
  // be taken, so the second register's full flag selects the source.
  always @(posedge vl_data_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vl_we_q       <= 1'b0;
      vl_want_q     <= {NK_BANKS{1'b0}};
      vl_bank_q     <= {NK_BANK_W{1'b0}};
      vl_row_q      <= {NK_ROW_W{1'b0}};
      vl_row_next_q <= {NK_ROW_W{1'b0}};
      vl_cost_q     <= {COST_W{1'b0}};
      vl_used_q     <= {COST_W{1'b0}};
    end else if (vl_skid_full_q) begin
      vl_we_q       <= vl_skid_we_q;
      vl_want_q     <= vl_skid_want_q;
      vl_bank_q     <= vl_skid_bank_q;
      vl_row_q      <= vl_skid_row_q;
      vl_row_next_q <= vl_skid_row_next_q;
      vl_cost_q     <= vl_skid_cost_q;
      vl_used_q     <= vl_skid_used_q;
    end else begin
      vl_we_q       <= vlreq_we_i;
      vl_want_q     <= vl_want;
      vl_bank_q     <= vl_bank;
      vl_row_q      <= vlreq_addr_i[NK_ROW_LSB+:NK_ROW_W];
      vl_row_next_q <= vl_row_after;
      vl_cost_q     <= vl_cost;
      vl_used_q     <= vl_words_used;
    end
  end

  always @(posedge vl_data_clk) begin
    vl_masks_q <= vl_skid_full_q ? vl_skid_masks_q : vl_masks;
    vl_words_q <= vl_skid_full_q ? vl_skid_words_q : vl_words;
    vl_tag_q   <= vl_skid_full_q ? vl_skid_tag_q : vlreq_tag_i;
  end

  always @(posedge vl_skid_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      vl_skid_we_q       <= 1'b0;
      vl_skid_want_q     <= {NK_BANKS{1'b0}};
      vl_skid_bank_q     <= {NK_BANK_W{1'b0}};
      vl_skid_row_q      <= {NK_ROW_W{1'b0}};
      vl_skid_row_next_q <= {NK_ROW_W{1'b0}};
      vl_skid_cost_q     <= {COST_W{1'b0}};
      vl_skid_used_q     <= {COST_W{1'b0}};
    end else begin
      vl_skid_we_q       <= vlreq_we_i;
      vl_skid_want_q     <= vl_want;
      vl_skid_bank_q     <= vl_bank;
      vl_skid_row_q      <= vlreq_addr_i[NK_ROW_LSB+:NK_ROW_W];
      vl_skid_row_next_q <= vl_row_after;
      vl_skid_cost_q     <= vl_cost;
      vl_skid_used_q     <= vl_words_used;
    end
  end

  always @(posedge vl_skid_clk) begin
    vl_skid_masks_q <= vl_masks;
    vl_skid_words_q <= vl_words;
    vl_skid_tag_q   <= vlreq_tag_i;
  end

  // No taken request waits for a bank or the NI, for the partition commit
  assign idle_o        = !d_full_q && !vl_full_q;

  assign dreq_fault_o  = d_fault;
  assign ireq_fault_o  = i_fault_q;
  assign vlreq_fault_o = vl_fault;
  assign vrreq_fault_o = vr_fault_q;

  // ---------------------------------------------------------------- regulator
  wire [NK_RATE_W-1:0] port_rate = cfg_own_i[NK_CFG_P_PRATE_LSB+:NK_RATE_W];
  wire [NK_BURST_W-1:0] port_burst = cfg_own_i[NK_CFG_P_PBURST_LSB+:NK_BURST_W];
  wire port_enable = cfg_own_i[NK_CFG_P_PEN];
  wire [TOKEN_W-1:0] token_full = {2'b00, port_burst, {NK_RATE_FRAC{1'b0}}};
  reg [TOKEN_W-1:0] tokens_q;

  // A grant is charged in the cycle after it, from registers, so the level
  // seen at the start of a cycle is the register minus that charge.
  reg [2:0] charged_q;
  reg [COST_W-1:0] charged_words_q;
  wire [              COST_W-1:0] token_charge = (charged_q[0] ? 5'd1 : 5'd0)
                                               + (charged_q[1] ? 5'd8 : 5'd0)
                                               + (charged_q[2] ? charged_words_q : 5'd0);
  wire [             TOKEN_W-1:0] token_level = tokens_q - {{(TOKEN_W - COST_W - NK_RATE_FRAC) {1'b0}},
                                                            token_charge, {NK_RATE_FRAC{1'b0}}};

  // A request can pay when the register, in whole words, covers the late
  // charge plus its own cost. The register is compared with that small sum
  // instead of subtracting the charge first, which keeps one carry chain off
  // the path to the arbiter. The sign bit of the register marks a debt.
  wire [TOKEN_W-NK_RATE_FRAC-1:0] token_words = tokens_q[TOKEN_W-1:NK_RATE_FRAC];

  function automatic afford;
    input enable;
    input [TOKEN_W-NK_RATE_FRAC-1:0] level;
    input [COST_W-1:0] charge;
    input [COST_W-1:0] cost;
    reg [COST_W:0] need;
    begin
      need = {1'b0, charge} + {1'b0, cost};
      afford = !enable || (!level[TOKEN_W-NK_RATE_FRAC-1]
                           && (level >= {{(TOKEN_W - NK_RATE_FRAC - COST_W - 1) {1'b0}}, need}));
    end
  endfunction

  wire d_afford = afford(port_enable, token_words, token_charge, 5'd1);
  wire i_afford = afford(port_enable, token_words, token_charge, 5'd8);
  wire vl_afford = afford(port_enable, token_words, token_charge, vl_used_q);

  // ---------------------------------------------------------------- arbiter requests
  wire [NK_BANK_W-1:0] d_bank = d_addr_q[NK_BANK_LSB+:NK_BANK_W];
  wire [NK_ROW_W-1:0] d_row = d_addr_q[NK_ROW_LSB+:NK_ROW_W];
  // The row after the first is registered with it, to keep the increment
  // off the hazard compare in the arbiter.
  wire [NK_ROW_W-1:0] vl_row_next = vl_row_next_q;
  wire [NK_OP_W-1:0] vl_op_q = vl_we_q ? NK_OP_WRITE : NK_OP_READ;
  reg [NK_BANKS*NK_ROW_W-1:0] vl_rows;

  always @* begin : vector_rows
    integer bank;
    for (bank = 0; bank < NK_BANKS; bank = bank + 1) begin
      vl_rows[bank*NK_ROW_W+:NK_ROW_W] = (bank[NK_BANK_W-1:0] < vl_bank_q) ? vl_row_next : vl_row_q;
    end
  end

  // Of the core and vector local registers, the one taken first is granted
  // first, because the other requester may already count its request as
  // ordered behind it (a scalar load after a vector store, a vector store
  // after a scalar load). A request taken in the same cycle as the other
  // port's is younger than it, since a vector instruction reaches nk_vlsu
  // only after every older scalar request has been taken.
  wire vl_first = vl_full_q && !(d_full_q && d_local_q && !vl_older_q);
  wire d_bid = run_i && d_full_q && d_local_q && d_afford && !(vl_full_q && vl_older_q);
  wire i_bid = run_i && i_seen_q && !i_fault_q && i_local_q && i_afford;
  wire vl_bid = run_i && vl_first && vl_afford;

  assign src_valid_o = {vl_bid, i_bid, d_bid};
  assign src_want_o  = {vl_want_q, {NK_BANKS{1'b1}}, {{(NK_BANKS - 1) {1'b0}}, 1'b1} << d_bank};
  assign src_row_o   = {vl_rows, {NK_BANKS{i_row_q}}, {NK_BANKS{d_row}}};
  assign src_cost_o  = {vl_cost_q, 5'd8, d_cost_q};
  assign src_op_o    = {vl_op_q, NK_OP_FETCH, d_op_q};
  assign src_mask_o  = {vl_masks_q, {NK_BLOCK_BYTES{1'b0}}, {NK_BANKS{d_mask_q}}};
  assign src_wdata_o = {vl_words_q, {NK_BLOCK_W{1'b0}}, {NK_BANKS{d_wdata_q}}};

  // ---------------------------------------------------------------- token bucket
  wire [TOKEN_W-1:0] token_refill = token_level + {{(TOKEN_W - NK_RATE_W) {1'b0}}, port_rate};
  // While a local request waits, the bucket may pass its burst by eight
  // words, so the tokens earned while the request waits for a bank are kept.
  wire local_waiting = (d_full_q && d_local_q) || (i_seen_q && !i_fault_q && i_local_q) || vl_full_q;
  wire [TOKEN_W-1:0] token_cap = token_full
                               + {{(TOKEN_W - NK_RATE_FRAC - 4) {1'b0}}, local_waiting, 3'b000,
                                  {NK_RATE_FRAC{1'b0}}};
  wire token_over = !token_refill[TOKEN_W-1] && (token_refill > token_cap);
  wire [TOKEN_W-1:0] token_capped = token_over ? token_cap : token_refill;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q        <= {TOKEN_W{1'b0}};
      charged_q       <= 3'd0;
      charged_words_q <= {COST_W{1'b0}};
    end else if (!port_enable) begin
      tokens_q        <= token_full;
      charged_q       <= 3'd0;
      charged_words_q <= {COST_W{1'b0}};
    end else begin
      tokens_q        <= token_capped;
      charged_q       <= grant_i;
      charged_words_q <= vl_used_q;
    end
  end

  // ---------------------------------------------------------------- remote channel
  // The selection is kept while the NI has not taken the request, so the
  // payload stays stable until the handshake.
  wire [SRCS-1:0] remote_bid;
  assign remote_bid[0] = run_i && d_full_q && !d_local_q;
  assign remote_bid[1] = run_i && i_seen_q && !i_fault_q && !i_local_q;
  assign remote_bid[2] = run_i && vr_seen_q && !vr_fault_q;

  reg       lock_q;
  reg [1:0] lock_src_q;
  reg [1:0] rr_q;
  reg [1:0] remote_sel;
  reg       remote_any;
  reg [1:0] candidate;

  always @* begin : remote_pick
    integer step;
    remote_sel = lock_src_q;
    remote_any = lock_q;
    candidate  = rr_q;
    if (!lock_q) begin
      for (step = 0; step < SRCS; step = step + 1) begin
        candidate = ({1'b0, rr_q} + step[2:0] >= 3'd3) ? rr_q + step[1:0] - 2'd3 : rr_q + step[1:0];
        if (!remote_any && remote_bid[candidate]) begin
          remote_any = 1'b1;
          remote_sel = candidate;
        end
      end
    end
  end

  wire remote_fire = remote_any && tpreq_ready_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q     <= 1'b0;
      lock_src_q <= 2'd0;
      rr_q       <= 2'd0;
    end else begin
      lock_q     <= remote_any && !tpreq_ready_i;
      lock_src_q <= remote_sel;
      if (remote_fire) begin
        rr_q <= (remote_sel == 2'd2) ? 2'd0 : remote_sel + 2'd1;
      end
    end
  end

  // Core data placed in block lanes
  wire [NK_BLOCK_BYTES-1:0] d_block_mask = {{(NK_BLOCK_BYTES - NK_WORD_BYTES) {1'b0}}, d_mask_q}
                                          << {d_bank, 3'b000};
  wire [NK_BLOCK_W-1:0] d_block_data = {NK_BANKS{d_wdata_q}};

  assign tpreq_valid_o = remote_any;
  assign tpreq_src_o   = (remote_sel == 2'd0) ? NK_SRC_CORE :
                         (remote_sel == 2'd1) ? NK_SRC_IFETCH : NK_SRC_VLSU;
  assign tpreq_id_o    = (remote_sel == 2'd0) ? {{(NK_TAG_W - NK_LOAD_ID_W) {1'b0}}, d_id_q} :
                         (remote_sel == 2'd1) ? {NK_TAG_W{1'b0}} : vrreq_id_i;
  assign tpreq_op_o    = (remote_sel == 2'd0) ? d_op_q :
                         (remote_sel == 2'd1) ? NK_OP_FETCH : vrreq_op_i;
  assign tpreq_size_o  = (remote_sel == 2'd0) ? d_size_q :
                         (remote_sel == 2'd1) ? NK_SZ_64 : vrreq_size_i;
  assign tpreq_addr_o  = (remote_sel == 2'd0) ? d_addr_q :
                         (remote_sel == 2'd1) ? ireq_addr_i : vrreq_addr_i;
  assign tpreq_mask_o  = (remote_sel == 2'd0) ? d_block_mask :
                         (remote_sel == 2'd1) ? {NK_BLOCK_BYTES{1'b0}} : vrreq_mask_i;
  assign tpreq_wdata_o = (remote_sel == 2'd0) ? d_block_data :
                         (remote_sel == 2'd1) ? {NK_BLOCK_W{1'b0}} : vrreq_wdata_i;

  // ---------------------------------------------------------------- handshakes
  wire remote_core = remote_fire && (remote_sel == 2'd0);
  wire remote_refill = remote_fire && (remote_sel == 2'd1);
  wire remote_vector = remote_fire && (remote_sel == 2'd2);

  assign d_leave       = grant_i[0] || remote_core;
  assign dgrant_o      = grant_i[0] && (d_op_q == NK_OP_READ);
  assign dgrant_id_o   = d_id_q;
  assign vl_leave      = grant_i[2];

  assign dreq_ready_o  = run_i && (!d_full_q || d_leave);
  assign ireq_ready_o  = run_i && i_seen_q && (i_fault_q || grant_i[1] || remote_refill);
  assign vlreq_ready_o = vl_ready_q;
  assign vrreq_ready_o = run_i && vr_seen_q && (vr_fault_q || remote_vector);

  // ---------------------------------------------------------------- local responses
  reg                           core_p1_q;
  reg                           core_p2_q;
  reg                           core_store_p1_q;
  reg                           core_store_p2_q;
  reg  [      NK_LOAD_ID_W-1:0] core_id_p1_q;
  reg  [      NK_LOAD_ID_W-1:0] core_id_p2_q;
  reg  [         NK_BANK_W-1:0] core_bank_p1_q;
  reg  [         NK_BANK_W-1:0] core_bank_p2_q;
  reg                           refill_p1_q;
  reg                           refill_p2_q;
  reg  [            BEAT_W-1:0] refill_beat_q;
  reg  [NK_BLOCK_W-BEAT_DW-1:0] refill_line_q;
  reg                           vector_p1_q;
  reg                           vector_p2_q;
  reg  [         NK_BANK_W-1:0] vector_bank_p1_q;
  reg  [         NK_BANK_W-1:0] vector_bank_p2_q;
  reg  [ (1<<NK_LOAD_ID_W)-1:0] remote_half_q;

  wire                          refill_beats_left = (refill_beat_q != 2'd0);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_p1_q        <= 1'b0;
      core_p2_q        <= 1'b0;
      core_store_p1_q  <= 1'b0;
      core_store_p2_q  <= 1'b0;
      core_id_p1_q     <= {NK_LOAD_ID_W{1'b0}};
      core_id_p2_q     <= {NK_LOAD_ID_W{1'b0}};
      core_bank_p1_q   <= {NK_BANK_W{1'b0}};
      core_bank_p2_q   <= {NK_BANK_W{1'b0}};
      refill_p1_q      <= 1'b0;
      refill_p2_q      <= 1'b0;
      refill_beat_q    <= 2'd0;
      refill_line_q    <= {(NK_BLOCK_W - BEAT_DW) {1'b0}};
      vector_p1_q      <= 1'b0;
      vector_p2_q      <= 1'b0;
      vector_bank_p1_q <= {NK_BANK_W{1'b0}};
      vector_bank_p2_q <= {NK_BANK_W{1'b0}};
      remote_half_q    <= {(1 << NK_LOAD_ID_W) {1'b0}};
    end else begin
      core_p1_q        <= grant_i[0];
      core_p2_q        <= core_p1_q;
      core_store_p1_q  <= d_op_q == NK_OP_WRITE;
      core_store_p2_q  <= core_store_p1_q;
      core_id_p1_q     <= d_id_q;
      core_id_p2_q     <= core_id_p1_q;
      core_bank_p1_q   <= d_bank;
      core_bank_p2_q   <= core_bank_p1_q;
      refill_p1_q      <= grant_i[1];
      refill_p2_q      <= refill_p1_q;
      vector_p1_q      <= grant_i[2] && !vl_we_q;
      vector_p2_q      <= vector_p1_q;
      vector_bank_p1_q <= vl_bank_q;
      vector_bank_p2_q <= vector_bank_p1_q;
      if (refill_p2_q) begin
        refill_beat_q <= 2'd1;
        refill_line_q <= bank_rsp_i[NK_BLOCK_W-1:BEAT_DW];
      end else if (refill_beats_left) begin
        refill_beat_q <= refill_beat_q + 2'd1;
        refill_line_q <= refill_line_q >> BEAT_DW;
      end
      if (remote_core && (d_op_q != NK_OP_WRITE)) begin
        remote_half_q[d_id_q] <= d_addr_q[NK_BANK_LSB];
      end
    end
  end

  // ---------------------------------------------------------------- responses
  // A local response always goes out in its own cycle; a remote beat for
  // the same requester waits with ready low.
  wire rsp_core = tprsp_valid_i && (tprsp_src_i == NK_SRC_CORE);
  wire rsp_refill = tprsp_valid_i && (tprsp_src_i == NK_SRC_IFETCH);
  wire rsp_vector = tprsp_valid_i && (tprsp_src_i == NK_SRC_VLSU);
  wire refill_local_now = refill_p2_q || refill_beats_left;

  assign tprsp_ready_o = run_i && !(rsp_core && core_p2_q) && !(rsp_refill && refill_local_now);

  wire [NK_WORD_W-1:0] core_local_word = bank_rsp_i[core_bank_p2_q*NK_WORD_W+:NK_WORD_W];
  wire [NK_WORD_W-1:0] core_remote_word = remote_half_q[tprsp_id_i[NK_LOAD_ID_W-1:0]]
                                        ? tprsp_data_i[BEAT_DW-1:NK_WORD_W]
                                        : tprsp_data_i[NK_WORD_W-1:0];

  assign drsp_valid_o = core_p2_q || (rsp_core && run_i);
  assign drsp_store_o = core_p2_q ? core_store_p2_q : tprsp_store_i;
  assign drsp_id_o = core_p2_q ? core_id_p2_q : tprsp_id_i[NK_LOAD_ID_W-1:0];
  assign drsp_data_o = core_p2_q ? core_local_word : core_remote_word;
  assign drsp_err_o = !core_p2_q && tprsp_err_i;

  assign irsp_valid_o = refill_local_now || (rsp_refill && run_i);
  assign irsp_beat_o = refill_p2_q ? 2'd0 : refill_beats_left ? refill_beat_q : tprsp_beat_i;
  assign irsp_data_o  = refill_p2_q ? bank_rsp_i[BEAT_DW-1:0] :
                        refill_beats_left ? refill_line_q[BEAT_DW-1:0] : tprsp_data_i;
  assign irsp_err_o = !refill_local_now && tprsp_err_i;

  reg [NK_BLOCK_W-1:0] vector_rotated;
  reg [ NK_BANK_W-1:0] vector_bank;
  always @* begin : vector_rotate
    integer bank;
    for (bank = 0; bank < NK_BANKS; bank = bank + 1) begin
      vector_bank = vector_bank_p2_q + bank[NK_BANK_W-1:0];
      vector_rotated[bank*NK_WORD_W+:NK_WORD_W] = bank_rsp_i[vector_bank*NK_WORD_W+:NK_WORD_W];
    end
  end

  assign vlrsp_valid_o = vector_p2_q;
  assign vlgrant_o     = grant_i[2];
  assign vlgrant_tag_o = vl_tag_q;
  assign vlrsp_data_o  = vector_rotated;

  assign vrrsp_valid_o = rsp_vector && run_i;
  assign vrrsp_id_o    = tprsp_id_i;
  assign vrrsp_store_o = tprsp_store_i;
  assign vrrsp_beat_o  = tprsp_beat_i;
  assign vrrsp_last_o  = tprsp_last_i;
  assign vrrsp_data_o  = tprsp_data_i;
  assign vrrsp_err_o   = tprsp_err_i;

endmodule
