// ============================================================================
// nk_core_pmp.v : eight-entry PMP check at 8-byte grain
// ============================================================================

module nk_core_pmp (
    addr_i,
    read_i,
    write_i,
    exec_i,
    priv_m_i,
    cfg_i,
    pmpaddr_i,
    mask_i,
    allow_o
);

  // ---------------------------------------------------------------- geometry
  localparam ENTRIES = 8;
  localparam PA_W = 38;

  // ---------------------------------------------------------------- pmpcfg fields
  localparam CFG_R = 0;
  localparam CFG_W = 1;
  localparam CFG_X = 2;
  localparam CFG_A_LSB = 3;
  localparam CFG_L = 7;

  localparam [1:0] A_TOR = 2'd1;
  localparam [1:0] A_NAPOT = 2'd3;

  input wire [39:2] addr_i;
  input wire read_i;
  input wire write_i;
  input wire exec_i;
  input wire priv_m_i;
  input wire [ENTRIES*8-1:0] cfg_i;
  input wire [ENTRIES*PA_W-1:0] pmpaddr_i;
  input wire [ENTRIES*PA_W-1:0] mask_i;
  output reg allow_o;

  // ---------------------------------------------------------------- per-entry match
  // TOR bounds are compared at the 8-byte grain, so bit 0 of pmpaddr is
  // ignored. An aligned access of up to 8 bytes never straddles a grain.
  // The lower bound of entry e is the upper bound of entry e - 1, so one
  // comparator per entry serves both.
  wire    [   PA_W-1:0] word_addr = addr_i[39:2];
  reg     [ENTRIES-1:0] below;
  reg     [ENTRIES-1:0] match;
  reg     [ENTRIES-1:0] perm_ok;

  integer               e_below;
  integer               e_match;
  integer               e_pick;

  always @(*) begin
    for (e_below = 0; e_below < ENTRIES; e_below = e_below + 1) begin
      below[e_below] = word_addr[PA_W-1:1] < pmpaddr_i[e_below*PA_W+1+:PA_W-1];
    end
  end

  always @(*) begin
    for (e_match = 0; e_match < ENTRIES; e_match = e_match + 1) begin
      case (cfg_i[e_match*8+CFG_A_LSB+:2])
        A_TOR: begin
          match[e_match] = below[e_match] && ((e_match == 0) || !below[(e_match+ENTRIES-1)%ENTRIES]);
        end
        A_NAPOT: begin
          match[e_match] = (((word_addr ^ pmpaddr_i[e_match*PA_W+:PA_W]) & ~mask_i[e_match*PA_W+:PA_W]) ==
                      {PA_W{1'b0}});
        end
        default: match[e_match] = 1'b0;
      endcase
      perm_ok[e_match] = (priv_m_i && !cfg_i[e_match*8+CFG_L]) ||
                   ((!read_i || cfg_i[e_match*8+CFG_R]) &&
                    (!write_i || cfg_i[e_match*8+CFG_W]) &&
                    (!exec_i || cfg_i[e_match*8+CFG_X]));
    end
  end

  // ---------------------------------------------------------------- priority
  always @(*) begin
    allow_o = priv_m_i;
    for (e_pick = ENTRIES - 1; e_pick >= 0; e_pick = e_pick - 1) begin
      if (match[e_pick]) begin
        allow_o = perm_ok[e_pick];
      end
    end
  end

endmodule
