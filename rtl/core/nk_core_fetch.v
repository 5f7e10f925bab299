// ============================================================================
// nk_core_fetch.v : fetch address, IF stage and branch history table
// ============================================================================

module nk_core_fetch (
    clk_i,
    rst_ni,
    fetch_en_i,
    boot_addr_i,
    redirect_i,
    redirect_pc_i,
    miss_block_i,
    id_ready_i,
    hold_i,
    inval_i,
    priv_m_i,
    pmp_cfg_i,
    pmp_addr_i,
    pmp_mask_i,
    bht_we_i,
    bht_index_i,
    bht_count_i,
    if_valid_o,
    if_pc_o,
    if_insn_o,
    if_fault_o,
    if_count_o,
    refill_busy_o,
    ireq_valid_o,
    ireq_ready_i,
    ireq_addr_o,
    ireq_fault_i,
    irsp_valid_i,
    irsp_beat_i,
    irsp_data_i,
    irsp_err_i
);

  `include "nk_addr.vh"

  // ---------------------------------------------------------------- geometry
  localparam BHT_ENTRIES = 512;
  localparam BHT_W = 9;
  localparam [1:0] BHT_RESET = 2'b01;
  localparam PMP_ENTRIES = 8;
  localparam PA_W = 38;
  localparam DATA_IDX = 9;

  input wire clk_i;
  input wire rst_ni;
  input wire fetch_en_i;
  input wire [NK_PADDR_W-1:0] boot_addr_i;
  input wire redirect_i;
  input wire [63:0] redirect_pc_i;
  input wire miss_block_i;
  input wire id_ready_i;
  input wire hold_i;
  input wire inval_i;
  input wire priv_m_i;
  input wire [PMP_ENTRIES*8-1:0] pmp_cfg_i;
  input wire [PMP_ENTRIES*PA_W-1:0] pmp_addr_i;
  input wire [PMP_ENTRIES*PA_W-1:0] pmp_mask_i;
  input wire bht_we_i;
  input wire [BHT_W-1:0] bht_index_i;
  input wire [1:0] bht_count_i;
  output wire if_valid_o;
  output wire [63:0] if_pc_o;
  output wire [31:0] if_insn_o;
  output wire if_fault_o;
  output wire [1:0] if_count_o;
  output wire refill_busy_o;
  output wire ireq_valid_o;
  input wire ireq_ready_i;
  output wire [NK_PADDR_W-1:0] ireq_addr_o;
  input wire ireq_fault_i;
  input wire irsp_valid_i;
  input wire [1:0] irsp_beat_i;
  input wire [127:0] irsp_data_i;
  input wire irsp_err_i;

  localparam ROW_W = DATA_IDX;

  reg                      started_q;
  reg  [             63:0] if_pc_q;
  reg                      ram_valid_q;
  reg  [        ROW_W-1:0] ram_row_q;
  reg                      hold_valid_q;
  reg  [             31:0] hold_insn_q;
  reg                      hold_fault_q;
  wire [2*BHT_ENTRIES-1:0] bht_counts;

  wire                     ic_busy;
  wire                     lk_hit;
  wire                     lk_fault;
  wire                     pmp_allow;
  wire [             31:0] lk_insn;

  // ---------------------------------------------------------------- IF checks
  wire                     hole = (if_pc_q[63:NK_PADDR_W] != {(64 - NK_PADDR_W) {1'b0}});
  wire                     pc_fault = hole || !pmp_allow;

  nk_core_pmp u_pmp (
      .addr_i   (if_pc_q[NK_PADDR_W-1:2]),
      .read_i   (1'b0),
      .write_i  (1'b0),
      .exec_i   (1'b1),
      .priv_m_i (priv_m_i),
      .cfg_i    (pmp_cfg_i),
      .pmpaddr_i(pmp_addr_i),
      .mask_i   (pmp_mask_i),
      .allow_o  (pmp_allow)
  );

  // ---------------------------------------------------------------- IF output
  // The RAM row read last cycle serves the PC in IF when it holds that PC.
  // An instruction that ID does not take is held here, so the RAM can move
  // on to the next row.
  wire ram_usable = started_q && ram_valid_q && (ram_row_q == if_pc_q[ROW_W+3:4]) && !hold_valid_q;
  wire lk_valid = ram_usable && (lk_hit || lk_fault || pc_fault);

  assign if_valid_o = hold_valid_q || lk_valid;
  assign if_insn_o  = hold_valid_q ? hold_insn_q : lk_insn;
  assign if_fault_o = hold_valid_q ? hold_fault_q : (lk_fault || pc_fault);
  assign if_pc_o    = if_pc_q;
  assign if_count_o = bht_counts[2*if_pc_q[BHT_W+1:2]+:2];

  // ---------------------------------------------------------------- fetch address
  // The RAM address does not depend on whether ID takes the instruction in
  // IF: while IF has one, the next row is read. Only redirects reach the
  // RAM address combinationally.
  wire consumed = if_valid_o && id_ready_i;
  wire if_has = hold_valid_q || ram_usable;
  wire [63:0] seq_pc = if_pc_q + 64'd4;
  wire [63:0] boot_pc = {{(64 - NK_PADDR_W) {1'b0}}, boot_addr_i};
  wire [ROW_W-1:0] fe_row = !started_q ? boot_addr_i[ROW_W+3:4] :
                            redirect_i ? redirect_pc_i[ROW_W+3:4] :
                            if_has ? seq_pc[ROW_W+3:4] : if_pc_q[ROW_W+3:4];
  wire [63:0] next_pc  = !started_q ? boot_pc : redirect_i ? redirect_pc_i : consumed ? seq_pc : if_pc_q;
  wire fe_start = started_q || fetch_en_i;
  wire fe_rd = fe_start && !ic_busy;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q    <= 1'b0;
      ram_valid_q  <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_fault_q <= 1'b0;
    end else begin
      started_q   <= fe_start;
      ram_valid_q <= fe_rd;
      if (redirect_i || consumed) begin
        hold_valid_q <= 1'b0;
      end else if (lk_valid) begin
        hold_valid_q <= 1'b1;
        hold_fault_q <= lk_fault || pc_fault;
      end
    end
  end

  // The PC takes the boot address in every cycle before the start, and the
  // row and held instruction are read only with their valid bits, so none
  // of them is reset.
  wire clk_hold;

  nk_clk_gate u_hold_gate (
      .clk_i(clk_i),
      .en_i (lk_valid),
      .clk_o(clk_hold)
  );

  always @(posedge clk_i) begin
    if_pc_q   <= next_pc;
    ram_row_q <= fe_row;
  end

  always @(posedge clk_hold) begin
    hold_insn_q <= lk_insn;
  end

  // ---------------------------------------------------------------- instruction cache
  nk_core_icache u_icache (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_en_i      (fe_rd),
      .rd_index_i   (fe_row),
      .lk_valid_i   (ram_usable),
      .lk_line_i    (if_pc_q[NK_PADDR_W-1:NK_BLOCK_LSB]),
      .lk_slot_i    (if_pc_q[3:2]),
      .lk_hit_o     (lk_hit),
      .lk_fault_o   (lk_fault),
      .lk_insn_o    (lk_insn),
      .miss_ok_i    (!redirect_i && !miss_block_i && !pc_fault),
      .busy_o       (ic_busy),
      .inval_i      (inval_i),
      .hold_i       (hold_i),
      .outstanding_o(refill_busy_o),
      .ireq_valid_o (ireq_valid_o),
      .ireq_ready_i (ireq_ready_i),
      .ireq_addr_o  (ireq_addr_o),
      .ireq_fault_i (ireq_fault_i),
      .irsp_valid_i (irsp_valid_i),
      .irsp_beat_i  (irsp_beat_i),
      .irsp_data_i  (irsp_data_i),
      .irsp_err_i   (irsp_err_i)
  );

  // ---------------------------------------------------------------- branch history table
  // Every counter loads through a clock gate of its own and resets to weakly
  // not taken.
  genvar entry;
  generate
    for (entry = 0; entry < BHT_ENTRIES; entry = entry + 1) begin : g_bht
      localparam [BHT_W-1:0] INDEX = entry;
      wire       clk_entry;
      reg  [1:0] count_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (bht_we_i && (bht_index_i == INDEX)),
          .clk_o(clk_entry)
      );

      always @(posedge clk_entry or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= BHT_RESET;
        end else begin
          count_q <= bht_count_i;
        end
      end

      assign bht_counts[2*entry+:2] = count_q;
    end
  endgenerate

endmodule
