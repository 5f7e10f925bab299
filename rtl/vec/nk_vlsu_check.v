// ============================================================================
// nk_vlsu_check.v : PMP, window and address map element check
// ============================================================================

module nk_vlsu_check (
    clk_i,
    rst_ni,
    tile_id_i,
    cfg_i,
    pmp_cfg_i,
    pmp_addr_i,
    priv_u_i,
    req_valid_i,
    req_ready_o,
    req_store_i,
    req_eew_i,
    req_base_i,
    req_vstart_i,
    req_evl_i,
    ext_start_i,
    ext_store_i,
    ext_eew_i,
    ext_valid_i,
    ext_end_i,
    ext_addr_i,
    ext_elem_i,
    busy_o,
    res_valid_o,
    res_defer_o,
    res_ext_o,
    res_fault_o,
    res_cause_o,
    res_tval_o,
    res_elem_o,
    res_local_o
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"
  `include "nk_vec.vh"

  localparam PMP_ENTRIES = 8;
  localparam PMP_ADDR_W = 38;
  localparam PMP_CFG_W = 8;
  localparam GRAIN_W = PMP_ADDR_W - 1;
  localparam ADDR_X_W = 41;

  // pmpcfg fields
  localparam PMP_R = 0;
  localparam PMP_W = 1;
  localparam PMP_A_LSB = 3;
  localparam PMP_L = 7;
  localparam [1:0] PMP_OFF = 2'd0;
  localparam [1:0] PMP_TOR = 2'd1;
  localparam [1:0] PMP_NA4 = 2'd2;

  // mcause values
  localparam [3:0] CAUSE_LD_MISALIGN = 4'd4;
  localparam [3:0] CAUSE_LD_ACCESS = 4'd5;
  localparam [3:0] CAUSE_ST_MISALIGN = 4'd6;
  localparam [3:0] CAUSE_ST_ACCESS = 4'd7;

  // check states
  localparam [1:0] CK_IDLE = 2'd0;
  localparam [1:0] CK_FAST = 2'd1;
  localparam [1:0] CK_SLOW = 2'd2;
  localparam [1:0] CK_DRAIN = 2'd3;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_TILE_ID_W-1:0] tile_id_i;
  input wire [NK_CFG_W-1:0] cfg_i;
  input wire [PMP_ENTRIES*PMP_CFG_W-1:0] pmp_cfg_i;
  input wire [PMP_ENTRIES*PMP_ADDR_W-1:0] pmp_addr_i;
  input wire priv_u_i;
  input wire req_valid_i;
  output wire req_ready_o;
  input wire req_store_i;
  input wire [1:0] req_eew_i;
  input wire [63:0] req_base_i;
  input wire [NK_VSTART_W-1:0] req_vstart_i;
  input wire [NK_VL_W-1:0] req_evl_i;
  input wire ext_start_i;
  input wire ext_store_i;
  input wire [1:0] ext_eew_i;
  input wire ext_valid_i;
  input wire ext_end_i;
  input wire [63:0] ext_addr_i;
  input wire [NK_VSTART_W-1:0] ext_elem_i;
  output wire busy_o;
  output reg res_valid_o;
  output reg res_defer_o;
  output reg res_ext_o;
  output reg res_fault_o;
  output reg [3:0] res_cause_o;
  output reg [63:0] res_tval_o;
  output reg [NK_VSTART_W-1:0] res_elem_o;
  output reg res_local_o;


  // ==========================================================================
  // Permission regions
  // ==========================================================================

  // The windows are one cycle behind the configuration bus, and the PMP
  // bounds follow the core's CSRs, which cannot change while the core holds
  // the instruction under check at WB.
  reg [NK_PART_W-1:0] tile_part;
  reg [NK_CFG_PART_W-1:0] part_cfg;
  reg [NK_PAGE_W-1:0] win_base_q[0:NK_WINDOWS-1];
  reg [NK_PAGE_W-1:0] win_limit_q[0:NK_WINDOWS-1];
  reg [NK_WINDOWS-1:0] win_rd_q;
  reg [NK_WINDOWS-1:0] win_wr_q;

  reg [GRAIN_W-1:0] pmp_bound[0:PMP_ENTRIES-1];
  reg [GRAIN_W-1:0] pmp_care[0:PMP_ENTRIES-1];
  reg [PMP_ENTRIES-1:0] pmp_tor;
  reg [PMP_ENTRIES-1:0] pmp_napot;
  reg [PMP_ENTRIES-1:0] pmp_rd;
  reg [PMP_ENTRIES-1:0] pmp_wr;
  reg [PMP_ENTRIES-1:0] pmp_lock;
  reg priv_u_q;

  reg [PMP_ADDR_W-1:0] pmp_entry;
  reg [PMP_ADDR_W-1:0] pmp_ones;
  reg [1:0] pmp_mode;

  always @(*) begin
    tile_part = cfg_i[NK_CFG_TILE_PART_LSB+NK_PART_W*tile_id_i+:NK_PART_W];
    part_cfg  = cfg_i[NK_CFG_PART_W*tile_part+:NK_CFG_PART_W];
  end

  // PMP entries at the 8-byte grain of the core: a TOR bound ignores
  // pmpaddr bit 0, and NA4 is taken as NAPOT, as the core's pmpcfg rules
  // make it. A NAPOT region is the grains that agree with pmpaddr in the
  // bits of pmp_care.
  always @(*) begin : pmp_fields
    integer k;
    integer n;

    for (k = 0; k < PMP_ENTRIES; k = k + 1) begin
      pmp_entry = pmp_addr_i[k*PMP_ADDR_W+:PMP_ADDR_W];
      pmp_mode = pmp_cfg_i[k*PMP_CFG_W+PMP_A_LSB+:2];
      pmp_ones[0] = 1'b1;
      for (n = 1; n < PMP_ADDR_W; n = n + 1) begin
        pmp_ones[n] = pmp_ones[n-1] && pmp_entry[n-1];
      end
      pmp_bound[k] = pmp_entry[PMP_ADDR_W-1:1];
      pmp_care[k] = ~pmp_ones[PMP_ADDR_W-1:1];
      pmp_tor[k] = pmp_mode == PMP_TOR;
      pmp_napot[k] = pmp_mode[1];
      pmp_rd[k] = pmp_cfg_i[k*PMP_CFG_W+PMP_R];
      pmp_wr[k] = pmp_cfg_i[k*PMP_CFG_W+PMP_W];
      pmp_lock[k] = pmp_cfg_i[k*PMP_CFG_W+PMP_L];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : region_state
    integer k;

    if (!rst_ni) begin
      for (k = 0; k < NK_WINDOWS; k = k + 1) begin
        win_base_q[k]  <= {NK_PAGE_W{1'b0}};
        win_limit_q[k] <= {NK_PAGE_W{1'b0}};
      end
      win_rd_q <= {NK_WINDOWS{1'b0}};
      win_wr_q <= {NK_WINDOWS{1'b0}};
      priv_u_q <= 1'b0;
    end else begin
      for (k = 0; k < NK_WINDOWS; k = k + 1) begin
        win_base_q[k]  <= part_cfg[NK_CFG_P_WIN_LSB+NK_CFG_WIN_W*k+NK_WIN_BASE_LSB+:NK_PAGE_W];
        win_limit_q[k] <= part_cfg[NK_CFG_P_WIN_LSB+NK_CFG_WIN_W*k+NK_WIN_LIMIT_LSB+:NK_PAGE_W];
        win_rd_q[k]    <= part_cfg[NK_CFG_P_WIN_LSB+NK_CFG_WIN_W*k+NK_WIN_PERM_LSB+NK_PERM_R];
        win_wr_q[k]    <= part_cfg[NK_CFG_P_WIN_LSB+NK_CFG_WIN_W*k+NK_WIN_PERM_LSB+NK_PERM_W_BIT];
      end
      priv_u_q <= priv_u_i;
    end
  end

  // ==========================================================================
  // Request state
  // ==========================================================================

  reg [1:0] ck_state_q;
  reg ck_store_q;
  reg ck_high_q;
  reg [3:0] ck_eb_q;

  // direct result of a misaligned or empty access
  reg dr_valid_q;
  reg dr_defer_q;

  // stage 1: one range under test
  reg s1_valid_q;
  reg s1_fast_q;
  reg s1_misalign_q;
  reg s1_end_q;
  reg [NK_VSTART_W-1:0] s1_elem_q;
  reg [ADDR_X_W-1:0] s1_lo_q;
  reg [ADDR_X_W-1:0] s1_hi_q;
  reg [63:NK_PADDR_W] s1_high_q;

  wire [3:0] req_eb = 4'd1 << req_eew_i;
  wire [12:0] req_lo_off = {4'd0, req_vstart_i} << req_eew_i;
  wire [12:0] req_end_off = {3'd0, req_evl_i} << req_eew_i;
  wire [ADDR_X_W-1:0] req_lo = {1'b0, req_base_i[NK_PADDR_W-1:0]} + {28'd0, req_lo_off};
  wire [ADDR_X_W-1:0] req_hi = {1'b0, req_base_i[NK_PADDR_W-1:0]} + {28'd0, req_end_off} - 1'b1;
  wire req_empty = {1'b0, req_vstart_i} >= req_evl_i;
  wire req_misalign = |(req_base_i[2:0] & (req_eb[2:0] - 3'd1));

  assign req_ready_o = ck_state_q == CK_IDLE;
  assign busy_o      = (ck_state_q != CK_IDLE);

  wire req_take = req_valid_i && req_ready_o;

  // ==========================================================================
  // Stage 2: compare the range against every region
  // ==========================================================================

  reg in_smem;
  reg in_dram;
  reg in_tile;
  reg own_lo;
  reg own_hi;
  reg win_ok;
  reg pmp_ok;
  reg pmp_found;
  reg pmp_hit_contain;
  reg pmp_hit_perm;
  reg pmp_hit_lock;
  reg range_ok;
  reg [GRAIN_W-1:0] grain_lo;
  reg [GRAIN_W-1:0] grain_hi;
  reg [PMP_ENTRIES-1:0] lo_below;
  reg [PMP_ENTRIES-1:0] hi_below;
  reg [PMP_ENTRIES-1:0] lo_in;
  reg [PMP_ENTRIES-1:0] hi_in;
  reg [PMP_ENTRIES-1:0] split;
  reg [PMP_ENTRIES-1:0] touch;
  reg [PMP_ENTRIES-1:0] contain;

  always @(*) begin : region_compare
    integer k;

    grain_lo = s1_lo_q[NK_PADDR_W-1:3];
    grain_hi = s1_hi_q[NK_PADDR_W-1:3];

    // address map
    in_smem = (s1_lo_q >= {1'b0, NK_SMEM_BASE})
           && (s1_hi_q < ({1'b0, NK_SMEM_BASE} + (41'd1 << NK_SMEM_SIZE_LOG)));
    in_dram = (s1_lo_q >= {1'b0, NK_DRAM_BASE}) && !s1_hi_q[ADDR_X_W-1];
    own_lo = (s1_lo_q[ADDR_X_W-1:NK_SMEM_SIZE_LOG] == {1'b0, NK_SMEM_BASE[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]})
          && (s1_lo_q[NK_TILE_MEM_LOG+:NK_TILE_ID_W] == tile_id_i);
    own_hi = (s1_hi_q[ADDR_X_W-1:NK_SMEM_SIZE_LOG] == {1'b0, NK_SMEM_BASE[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]})
          && (s1_hi_q[NK_TILE_MEM_LOG+:NK_TILE_ID_W] == tile_id_i);
    in_tile = own_lo && own_hi;

    // partition windows
    win_ok = 1'b0;
    for (k = 0; k < NK_WINDOWS; k = k + 1) begin
      if ((ck_store_q ? win_wr_q[k] : win_rd_q[k])
          && (win_base_q[k] <= s1_lo_q[NK_PAGE_LSB+:NK_PAGE_W])
          && (s1_hi_q[NK_PAGE_LSB+:NK_PAGE_W] <= win_limit_q[k])) begin
        win_ok = 1'b1;
      end
    end

    // Each end of the range is compared once with every TOR bound and NAPOT
    // region. A NAPOT region that may lie between the ends without holding
    // either counts as touched, which defers such a range to the element
    // walk. An element never spans two grains, so its ends agree.
    for (k = 0; k < PMP_ENTRIES; k = k + 1) begin
      lo_below[k] = grain_lo < pmp_bound[k];
      hi_below[k] = grain_hi < pmp_bound[k];
      lo_in[k] = ((grain_lo ^ pmp_bound[k]) & pmp_care[k]) == {GRAIN_W{1'b0}};
      hi_in[k] = ((grain_hi ^ pmp_bound[k]) & pmp_care[k]) == {GRAIN_W{1'b0}};
      split[k] = ((grain_lo ^ grain_hi) & pmp_care[k]) != {GRAIN_W{1'b0}};
    end
    for (k = 0; k < PMP_ENTRIES; k = k + 1) begin
      if (pmp_tor[k]) begin
        touch[k]   = lo_below[k] && !((k != 0) && hi_below[(k+PMP_ENTRIES-1)%PMP_ENTRIES]);
        contain[k] = hi_below[k] && !((k != 0) && lo_below[(k+PMP_ENTRIES-1)%PMP_ENTRIES]);
      end else if (pmp_napot[k]) begin
        touch[k]   = lo_in[k] || hi_in[k] || split[k];
        contain[k] = lo_in[k] && hi_in[k];
      end else begin
        touch[k]   = 1'b0;
        contain[k] = 1'b0;
      end
    end

    // the lowest entry touching the range decides, and must hold all of it
    pmp_found       = 1'b0;
    pmp_hit_contain = 1'b0;
    pmp_hit_perm    = 1'b0;
    pmp_hit_lock    = 1'b0;
    for (k = PMP_ENTRIES - 1; k >= 0; k = k - 1) begin
      if (touch[k]) begin
        pmp_found       = 1'b1;
        pmp_hit_contain = contain[k];
        pmp_hit_perm    = ck_store_q ? pmp_wr[k] : pmp_rd[k];
        pmp_hit_lock    = pmp_lock[k];
      end
    end
    if (!pmp_found) begin
      pmp_ok = !priv_u_q;
    end else if (!pmp_hit_contain) begin
      pmp_ok = 1'b0;
    end else begin
      pmp_ok = pmp_hit_perm || (!priv_u_q && !pmp_hit_lock);
    end

    // A range with bytes both in and outside the tile's own memory is left
    // to the element walk, which sends each element on the path of its home.
    range_ok = !ck_high_q && !s1_hi_q[ADDR_X_W-1] && (in_smem || in_dram) && win_ok && pmp_ok
            && (own_lo == own_hi);
  end

  // stage 2 result
  reg s2_valid_q;
  reg s2_fast_q;
  reg s2_end_q;
  reg s2_ok_q;
  reg s2_misalign_q;
  reg s2_tile_q;
  reg [NK_VSTART_W-1:0] s2_elem_q;
  reg [NK_PADDR_W-1:0] s2_lo_q;
  reg [63:NK_PADDR_W] s2_high_q;

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  // A unit-stride access is checked as one range. When the range is not
  // wholly permitted, or the base is misaligned, the check is deferred: the
  // element engine walks the active elements in order once the mask can be
  // read, and feeds their addresses back here one per cycle, ending the list
  // with a marker that passes.
  wire fast_pass = s2_valid_q && s2_fast_q && s2_ok_q;
  wire fast_fail = s2_valid_q && s2_fast_q && !s2_ok_q;
  wire ext_fail = s2_valid_q && !s2_fast_q && !s2_ok_q;
  wire ext_done = s2_valid_q && !s2_fast_q && s2_ok_q && s2_end_q;
  wire ext_issue = (ck_state_q == CK_SLOW) && ext_valid_i && !ext_fail && !ext_done;
  // An element address at or above 2^40 is marked in bit 40 so that the
  // range check refuses it. Its upper bits travel beside it to mtval.
  wire [ADDR_X_W-1:0] ext_addr = {|ext_addr_i[63:NK_PADDR_W], ext_addr_i[NK_PADDR_W-1:0]};
  wire [ADDR_X_W-1:0] ext_last = ext_addr + {{(ADDR_X_W - 4) {1'b0}}, ck_eb_q} - 1'b1;

  always @(*) begin
    res_valid_o = (dr_valid_q && !dr_defer_q) || fast_pass || ext_fail || ext_done;
    res_defer_o = (dr_valid_q && dr_defer_q) || fast_fail;
    res_ext_o = ext_fail || ext_done;
    res_fault_o = ext_fail;
    res_cause_o = s2_misalign_q ? (ck_store_q ? CAUSE_ST_MISALIGN : CAUSE_LD_MISALIGN)
                                : (ck_store_q ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS);
    res_tval_o = {s2_high_q, s2_lo_q};
    res_elem_o = s2_elem_q;
    res_local_o = fast_pass && s2_tile_q;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ck_state_q    <= CK_IDLE;
      ck_store_q    <= 1'b0;
      ck_high_q     <= 1'b0;
      ck_eb_q       <= 4'd0;
      dr_valid_q    <= 1'b0;
      dr_defer_q    <= 1'b0;
      s1_valid_q    <= 1'b0;
      s1_fast_q     <= 1'b0;
      s1_misalign_q <= 1'b0;
      s1_end_q      <= 1'b0;
      s1_elem_q     <= {NK_VSTART_W{1'b0}};
      s1_lo_q       <= {ADDR_X_W{1'b0}};
      s1_hi_q       <= {ADDR_X_W{1'b0}};
      s1_high_q     <= {(64 - NK_PADDR_W) {1'b0}};
      s2_valid_q    <= 1'b0;
      s2_fast_q     <= 1'b0;
      s2_end_q      <= 1'b0;
      s2_ok_q       <= 1'b0;
      s2_misalign_q <= 1'b0;
      s2_tile_q     <= 1'b0;
      s2_elem_q     <= {NK_VSTART_W{1'b0}};
      s2_lo_q       <= {NK_PADDR_W{1'b0}};
      s2_high_q     <= {(64 - NK_PADDR_W) {1'b0}};
    end else begin
      dr_valid_q    <= 1'b0;
      s1_valid_q    <= 1'b0;

      // stage 2 drops whatever follows a faulting element
      s2_valid_q    <= s1_valid_q && !ext_fail && !ext_done;
      s2_fast_q     <= s1_fast_q;
      s2_end_q      <= s1_end_q;
      s2_ok_q       <= (range_ok && !s1_misalign_q) || s1_end_q;
      s2_misalign_q <= s1_misalign_q;
      s2_tile_q     <= in_tile;
      s2_elem_q     <= s1_elem_q;
      s2_lo_q       <= s1_lo_q[NK_PADDR_W-1:0];
      s2_high_q     <= s1_high_q;

      case (ck_state_q)
        CK_IDLE: begin
          if (req_take) begin
            ck_store_q    <= req_store_i;
            ck_high_q     <= |req_base_i[63:NK_PADDR_W];
            ck_eb_q       <= req_eb;
            dr_valid_q    <= req_empty || req_misalign;
            dr_defer_q    <= !req_empty;
            s1_valid_q    <= !req_empty && !req_misalign;
            s1_fast_q     <= 1'b1;
            s1_misalign_q <= 1'b0;
            s1_end_q      <= 1'b0;
            s1_elem_q     <= req_vstart_i;
            s1_lo_q       <= req_lo;
            s1_hi_q       <= req_hi;
            s1_high_q     <= {(64 - NK_PADDR_W) {1'b0}};
            ck_state_q    <= (req_empty || req_misalign) ? CK_DRAIN : CK_FAST;
          end else if (ext_start_i) begin
            ck_store_q <= ext_store_i;
            ck_high_q  <= 1'b0;
            ck_eb_q    <= 4'd1 << ext_eew_i;
            ck_state_q <= CK_SLOW;
          end
        end

        CK_FAST: begin
          if (s2_valid_q) begin
            ck_state_q <= CK_IDLE;
          end
        end

        CK_SLOW: begin
          if (ext_issue) begin
            s1_valid_q    <= 1'b1;
            s1_fast_q     <= 1'b0;
            s1_end_q      <= ext_end_i;
            s1_misalign_q <= !ext_end_i && |(ext_addr_i[2:0] & (ck_eb_q[2:0] - 3'd1));
            s1_elem_q     <= ext_elem_i;
            s1_lo_q       <= ext_addr;
            s1_hi_q       <= ext_addr[ADDR_X_W-1] ? {ADDR_X_W{1'b1}} : ext_last;
            s1_high_q     <= ext_addr_i[63:NK_PADDR_W];
          end
          if (ext_fail || ext_done) begin
            ck_state_q <= CK_IDLE;
          end
        end

        default: begin
          ck_state_q <= CK_IDLE;
        end
      endcase
    end
  end

endmodule
