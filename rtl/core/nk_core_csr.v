// ============================================================================
// nk_core_csr.v : machine CSRs, PMP registers, traps and interrupts
// ============================================================================

module nk_core_csr (
    clk_i,
    rst_ni,
    hart_id_i,
    id_addr_i,
    id_write_i,
    id_illegal_o,
    wb_addr_i,
    wb_write_i,
    wb_fn_i,
    wb_operand_i,
    wb_rdata_o,
    wb_vec_o,
    vec_dirty_i,
    retire_i,
    trap_i,
    trap_intr_i,
    trap_code_i,
    trap_pc_i,
    trap_tval_i,
    trap_target_o,
    mret_i,
    mepc_o,
    mtip_i,
    msip_i,
    meip_i,
    barrier_evt_i,
    irq_pending_o,
    irq_code_o,
    wake_o,
    priv_m_o,
    dpriv_m_o,
    vs_on_o,
    tw_o,
    pmp_cfg_o,
    pmp_addr_o,
    pmp_mask_o
);

  `include "nk_addr.vh"

  // ---------------------------------------------------------------- CSR addresses
  localparam [11:0] CSR_VSTART = 12'h008;
  localparam [11:0] CSR_VXSAT = 12'h009;
  localparam [11:0] CSR_VXRM = 12'h00A;
  localparam [11:0] CSR_VCSR = 12'h00F;
  localparam [11:0] CSR_VL = 12'hC20;
  localparam [11:0] CSR_VTYPE = 12'hC21;
  localparam [11:0] CSR_VLENB = 12'hC22;
  localparam [11:0] CSR_MSTATUS = 12'h300;
  localparam [11:0] CSR_MISA = 12'h301;
  localparam [11:0] CSR_MIE = 12'h304;
  localparam [11:0] CSR_MTVEC = 12'h305;
  localparam [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam [11:0] CSR_MENVCFG = 12'h30A;
  localparam [11:0] CSR_MCOUNTINH = 12'h320;
  localparam [11:0] CSR_MSCRATCH = 12'h340;
  localparam [11:0] CSR_MEPC = 12'h341;
  localparam [11:0] CSR_MCAUSE = 12'h342;
  localparam [11:0] CSR_MTVAL = 12'h343;
  localparam [11:0] CSR_MIP = 12'h344;
  localparam [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam [11:0] CSR_PMPADDR0 = 12'h3B0;
  localparam [11:0] CSR_MCYCLE = 12'hB00;
  localparam [11:0] CSR_MINSTRET = 12'hB02;
  localparam [11:0] CSR_CYCLE = 12'hC00;
  localparam [11:0] CSR_INSTRET = 12'hC02;
  localparam [11:0] CSR_MVENDORID = 12'hF11;
  localparam [11:0] CSR_MHARTID = 12'hF14;
  localparam [11:0] CSR_MCONFIGPTR = 12'hF15;

  // ---------------------------------------------------------------- mstatus fields
  localparam MS_MIE = 3;
  localparam MS_MPIE = 7;
  localparam MS_VS_LSB = 9;
  localparam MS_MPP_LSB = 11;
  localparam MS_MPRV = 17;
  localparam MS_TW = 21;
  localparam MS_UXL_LSB = 32;
  localparam MS_SD = 63;

  // ---------------------------------------------------------------- mcounteren fields
  localparam MCE_CY = 0;
  localparam MCE_IR = 2;

  localparam [1:0] VS_OFF = 2'd0;
  localparam [1:0] VS_DIRTY = 2'd3;
  localparam [1:0] PRV_U = 2'd0;
  localparam [1:0] PRV_M = 2'd3;
  localparam [1:0] XLEN_64 = 2'd2;

  // ---------------------------------------------------------------- interrupt bits
  localparam IRQ_MSI = 3;
  localparam IRQ_MTI = 7;
  localparam IRQ_MEI = 11;
  localparam IRQ_BAR = 16;

  localparam [63:0] MISA_VALUE = 64'h8000_0000_0010_1101;
  localparam [63:0] MIE_MASK = 64'h0000_0000_0001_0888;
  localparam [63:0] VLENB_VALUE = 64'd64;

  // ---------------------------------------------------------------- PMP geometry
  localparam ENTRIES = 8;
  localparam PA_W = 38;
  localparam [1:0] A_TOR = 2'd1;
  localparam [1:0] A_NA4 = 2'd2;
  localparam [1:0] A_NAPOT = 2'd3;

  localparam [1:0] FN_WRITE = 2'b01;
  localparam [1:0] FN_SET = 2'b10;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_HART_W-1:0] hart_id_i;
  input wire [11:0] id_addr_i;
  input wire id_write_i;
  output reg id_illegal_o;
  input wire [11:0] wb_addr_i;
  input wire wb_write_i;
  input wire [1:0] wb_fn_i;
  input wire [63:0] wb_operand_i;
  output reg [63:0] wb_rdata_o;
  output wire wb_vec_o;
  input wire vec_dirty_i;
  input wire retire_i;
  input wire trap_i;
  input wire trap_intr_i;
  input wire [4:0] trap_code_i;
  input wire [63:2] trap_pc_i;
  input wire [63:0] trap_tval_i;
  output wire [63:0] trap_target_o;
  input wire mret_i;
  output wire [63:0] mepc_o;
  input wire mtip_i;
  input wire msip_i;
  input wire meip_i;
  input wire barrier_evt_i;
  output reg irq_pending_o;
  output reg [4:0] irq_code_o;
  output reg wake_o;
  output wire priv_m_o;
  output wire dpriv_m_o;
  output wire vs_on_o;
  output wire tw_o;
  output wire [ENTRIES*8-1:0] pmp_cfg_o;
  output wire [ENTRIES*PA_W-1:0] pmp_addr_o;
  output reg [ENTRIES*PA_W-1:0] pmp_mask_o;

  // ---------------------------------------------------------------- state
  reg priv_m_q;
  reg mie_q;
  reg mpie_q;
  reg [1:0] mpp_q;
  reg [1:0] vs_q;
  reg mprv_q;
  reg tw_q;
  reg [63:2] mtvec_base_q;
  reg mtvec_vec_q;
  reg [63:0] mscratch_q;
  reg [63:2] mepc_q;
  reg mcause_intr_q;
  reg [4:0] mcause_code_q;
  reg [63:0] mtval_q;
  reg [63:0] mie_en_q;
  reg bar_pend_q;
  reg mtip_q;
  reg msip_q;
  reg meip_q;
  reg [63:0] mcycle_q;
  reg [63:0] minstret_q;
  reg mcounteren_cy_q;
  reg mcounteren_ir_q;
  wire [7:0] pmp_cfg[0:ENTRIES-1];
  wire [PA_W-1:0] pmp_addr[0:ENTRIES-1];

  integer e_legal;
  integer e_mask;
  integer e_rd;
  integer e_rdata;
  integer k;

  // ---------------------------------------------------------------- address classes
  wire id_vec    = (id_addr_i == CSR_VSTART) || (id_addr_i == CSR_VXSAT) || (id_addr_i == CSR_VXRM) ||
                   (id_addr_i == CSR_VCSR) || (id_addr_i == CSR_VL) || (id_addr_i == CSR_VTYPE) ||
                   (id_addr_i == CSR_VLENB);
  wire id_zero   = (id_addr_i == CSR_MENVCFG) || (id_addr_i == CSR_MCOUNTINH) ||
                   ((id_addr_i >= 12'h323) && (id_addr_i <= 12'h33F)) ||
                   ((id_addr_i >= 12'hB03) && (id_addr_i <= 12'hB1F)) ||
                   ((id_addr_i >= CSR_MVENDORID) && (id_addr_i <= CSR_MCONFIGPTR));
  wire id_mach   = (id_addr_i == CSR_MSTATUS) || (id_addr_i == CSR_MISA) || (id_addr_i == CSR_MIE) ||
                   (id_addr_i == CSR_MTVEC) || (id_addr_i == CSR_MSCRATCH) || (id_addr_i == CSR_MEPC) ||
                   (id_addr_i == CSR_MCAUSE) || (id_addr_i == CSR_MTVAL) || (id_addr_i == CSR_MIP) ||
                   (id_addr_i == CSR_MCYCLE) || (id_addr_i == CSR_MINSTRET) ||
                   (id_addr_i == CSR_MCOUNTEREN);
  wire id_cycle = (id_addr_i == CSR_CYCLE);
  wire id_instret = (id_addr_i == CSR_INSTRET);
  wire id_user_cnt = id_cycle || id_instret;
  wire id_pmpcfg = (id_addr_i[11:4] == CSR_PMPCFG0[11:4]) && !id_addr_i[0];
  wire id_pmpadr = (id_addr_i >= CSR_PMPADDR0) && (id_addr_i <= 12'h3EF);
  wire id_known = id_vec || id_zero || id_mach || id_pmpcfg || id_pmpadr || id_user_cnt;

  always @(*) begin
    id_illegal_o = !id_known ||
                   ((id_addr_i[9:8] != 2'b00) && !priv_m_q) ||
                   ((id_addr_i[11:10] == 2'b11) && id_write_i) ||
                   (id_vec && (vs_q == VS_OFF)) ||
                   (id_cycle && !priv_m_q && !mcounteren_cy_q) ||
                   (id_instret && !priv_m_q && !mcounteren_ir_q);
  end

  assign wb_vec_o = (wb_addr_i == CSR_VSTART) || (wb_addr_i == CSR_VXSAT) || (wb_addr_i == CSR_VXRM) ||
                    (wb_addr_i == CSR_VCSR) || (wb_addr_i == CSR_VL) || (wb_addr_i == CSR_VTYPE);

  // ---------------------------------------------------------------- read view
  wire [63:0] mstatus_rd = ({63'd0, (vs_q == VS_DIRTY)} << MS_SD) |
                           ({62'd0, XLEN_64} << MS_UXL_LSB) |
                           ({63'd0, tw_q} << MS_TW) |
                           ({63'd0, mprv_q} << MS_MPRV) |
                           ({62'd0, mpp_q} << MS_MPP_LSB) |
                           ({62'd0, vs_q} << MS_VS_LSB) |
                           ({63'd0, mpie_q} << MS_MPIE) |
                           ({63'd0, mie_q} << MS_MIE);
  wire [63:0] mcounteren_rd = ({63'd0, mcounteren_ir_q} << MCE_IR) |
                              ({63'd0, mcounteren_cy_q} << MCE_CY);
  wire [63:0] mip_rd     = ({63'd0, bar_pend_q} << IRQ_BAR) | ({63'd0, meip_q} << IRQ_MEI) |
                           ({63'd0, mtip_q} << IRQ_MTI) | ({63'd0, msip_q} << IRQ_MSI);

  reg [63:0] pmpcfg_rd;
  reg [PA_W-1:0] pmpaddr_rd[0:ENTRIES-1];

  always @(*) begin
    for (e_rd = 0; e_rd < ENTRIES; e_rd = e_rd + 1) begin
      pmpcfg_rd[e_rd*8+:8] = pmp_cfg[e_rd];
      pmpaddr_rd[e_rd]     = pmp_addr[e_rd];
      if (pmp_cfg[e_rd][4] == 1'b0) begin
        pmpaddr_rd[e_rd][0] = 1'b0;
      end
    end
  end

  always @(*) begin
    wb_rdata_o = 64'd0;
    case (wb_addr_i)
      CSR_VLENB:      wb_rdata_o = VLENB_VALUE;
      CSR_MSTATUS:    wb_rdata_o = mstatus_rd;
      CSR_MISA:       wb_rdata_o = MISA_VALUE;
      CSR_MIE:        wb_rdata_o = mie_en_q;
      CSR_MCOUNTEREN: wb_rdata_o = mcounteren_rd;
      CSR_MTVEC:      wb_rdata_o = {mtvec_base_q, 1'b0, mtvec_vec_q};
      CSR_MSCRATCH:   wb_rdata_o = mscratch_q;
      CSR_MEPC:       wb_rdata_o = {mepc_q, 2'b00};
      CSR_MCAUSE:     wb_rdata_o = {mcause_intr_q, 58'd0, mcause_code_q};
      CSR_MTVAL:      wb_rdata_o = mtval_q;
      CSR_MIP:        wb_rdata_o = mip_rd;
      CSR_MCYCLE:     wb_rdata_o = mcycle_q;
      CSR_MINSTRET:   wb_rdata_o = minstret_q;
      CSR_CYCLE:      wb_rdata_o = mcycle_q;
      CSR_INSTRET:    wb_rdata_o = minstret_q;
      CSR_MHARTID:    wb_rdata_o = {{(64 - NK_HART_W) {1'b0}}, hart_id_i};
      CSR_PMPCFG0:    wb_rdata_o = pmpcfg_rd;
      default: begin
        for (e_rdata = 0; e_rdata < ENTRIES; e_rdata = e_rdata + 1) begin
          if (wb_addr_i == (CSR_PMPADDR0 + e_rdata[11:0])) begin
            wb_rdata_o = {{(64 - PA_W) {1'b0}}, pmpaddr_rd[e_rdata]};
          end
        end
      end
    endcase
  end

  // ---------------------------------------------------------------- write value
  reg [63:0] wdata;

  always @(*) begin
    case (wb_fn_i)
      FN_WRITE: wdata = wb_operand_i;
      FN_SET:   wdata = wb_rdata_o | wb_operand_i;
      default:  wdata = wb_rdata_o & ~wb_operand_i;
    endcase
  end

  // WARL rules for one pmpcfg byte: reserved bits read zero, NA4 becomes
  // NAPOT because the grain is 8 bytes, and W without R is dropped.
  function [7:0] pmpcfg_legal;
    input lock;
    input [4:0] low;
    begin
      pmpcfg_legal = {lock, 2'b00, low};
      if (low[4:3] == A_NA4) begin
        pmpcfg_legal[4:3] = A_NAPOT;
      end
      if (!low[0]) begin
        pmpcfg_legal[1] = 1'b0;
      end
    end
  endfunction

  wire       wr_mstatus = wb_write_i && (wb_addr_i == CSR_MSTATUS);
  wire       wr_mcycle = wb_write_i && (wb_addr_i == CSR_MCYCLE);
  wire       wr_minstret = wb_write_i && (wb_addr_i == CSR_MINSTRET);
  wire       wr_mip = wb_write_i && (wb_addr_i == CSR_MIP);
  wire       wr_mcounteren = wb_write_i && (wb_addr_i == CSR_MCOUNTEREN);
  wire       wr_vec = wb_write_i && wb_vec_o;

  reg  [7:0] cfg_legal                                                   [0:ENTRIES-1];

  always @(*) begin
    for (e_legal = 0; e_legal < ENTRIES; e_legal = e_legal + 1) begin
      cfg_legal[e_legal] = pmpcfg_legal(wdata[e_legal*8+7], wdata[e_legal*8+:5]);
    end
  end

  // ---------------------------------------------------------------- privilege and status
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_m_q <= 1'b1;
      mie_q    <= 1'b0;
      mpie_q   <= 1'b0;
      mpp_q    <= PRV_U;
      vs_q     <= VS_OFF;
      mprv_q   <= 1'b0;
      tw_q     <= 1'b0;
    end else if (trap_i) begin
      priv_m_q <= 1'b1;
      mie_q    <= 1'b0;
      mpie_q   <= mie_q;
      mpp_q    <= priv_m_q ? PRV_M : PRV_U;
    end else if (mret_i) begin
      priv_m_q <= (mpp_q == PRV_M);
      mie_q    <= mpie_q;
      mpie_q   <= 1'b1;
      mpp_q    <= PRV_U;
      if (mpp_q != PRV_M) begin
        mprv_q <= 1'b0;
      end
    end else begin
      if (wr_mstatus) begin
        mie_q  <= wdata[MS_MIE];
        mpie_q <= wdata[MS_MPIE];
        mpp_q  <= (wdata[MS_MPP_LSB+:2] == PRV_M) ? PRV_M : PRV_U;
        vs_q   <= wdata[MS_VS_LSB+:2];
        mprv_q <= wdata[MS_MPRV];
        tw_q   <= wdata[MS_TW];
      end
      if (vec_dirty_i || wr_vec) begin
        vs_q <= VS_DIRTY;
      end
    end
  end

  // ---------------------------------------------------------------- trap registers
  // Each register loads through a clock gate of its own, on a trap or on a
  // write of its address.
  wire wr_mtvec = wb_write_i && (wb_addr_i == CSR_MTVEC);
  wire wr_mscratch = wb_write_i && (wb_addr_i == CSR_MSCRATCH);
  wire wr_mepc = wb_write_i && (wb_addr_i == CSR_MEPC);
  wire wr_mcause = wb_write_i && (wb_addr_i == CSR_MCAUSE);
  wire wr_mtval = wb_write_i && (wb_addr_i == CSR_MTVAL);
  wire wr_mie = wb_write_i && (wb_addr_i == CSR_MIE);
  wire clk_mtvec;
  wire clk_mscratch;
  wire clk_mepc;
  wire clk_mcause;
  wire clk_mtval;
  wire clk_mie;

  nk_clk_gate u_mtvec_gate (
      .clk_i(clk_i),
      .en_i (wr_mtvec && !trap_i),
      .clk_o(clk_mtvec)
  );

  nk_clk_gate u_mscratch_gate (
      .clk_i(clk_i),
      .en_i (wr_mscratch && !trap_i),
      .clk_o(clk_mscratch)
  );

  nk_clk_gate u_mepc_gate (
      .clk_i(clk_i),
      .en_i (trap_i || wr_mepc),
      .clk_o(clk_mepc)
  );

  nk_clk_gate u_mcause_gate (
      .clk_i(clk_i),
      .en_i (trap_i || wr_mcause),
      .clk_o(clk_mcause)
  );

  nk_clk_gate u_mtval_gate (
      .clk_i(clk_i),
      .en_i (trap_i || wr_mtval),
      .clk_o(clk_mtval)
  );

  nk_clk_gate u_mie_gate (
      .clk_i(clk_i),
      .en_i (wr_mie && !trap_i),
      .clk_o(clk_mie)
  );

  always @(posedge clk_mtvec or negedge rst_ni) begin
    if (!rst_ni) begin
      mtvec_base_q <= 62'd0;
      mtvec_vec_q  <= 1'b0;
    end else begin
      mtvec_base_q <= wdata[63:2];
      mtvec_vec_q  <= wdata[0];
    end
  end

  always @(posedge clk_mscratch or negedge rst_ni) begin
    if (!rst_ni) begin
      mscratch_q <= 64'd0;
    end else begin
      mscratch_q <= wdata;
    end
  end

  always @(posedge clk_mepc or negedge rst_ni) begin
    if (!rst_ni) begin
      mepc_q <= 62'd0;
    end else begin
      mepc_q <= trap_i ? trap_pc_i[63:2] : wdata[63:2];
    end
  end

  always @(posedge clk_mcause or negedge rst_ni) begin
    if (!rst_ni) begin
      mcause_intr_q <= 1'b0;
      mcause_code_q <= 5'd0;
    end else begin
      mcause_intr_q <= trap_i ? trap_intr_i : wdata[63];
      mcause_code_q <= trap_i ? trap_code_i : wdata[4:0];
    end
  end

  always @(posedge clk_mtval or negedge rst_ni) begin
    if (!rst_ni) begin
      mtval_q <= 64'd0;
    end else begin
      mtval_q <= trap_i ? trap_tval_i : wdata;
    end
  end

  always @(posedge clk_mie or negedge rst_ni) begin
    if (!rst_ni) begin
      mie_en_q <= 64'd0;
    end else begin
      mie_en_q <= wdata & MIE_MASK;
    end
  end

  // ---------------------------------------------------------------- counters
  wire clk_minstret;

  nk_clk_gate u_minstret_gate (
      .clk_i(clk_i),
      .en_i (wr_minstret || retire_i),
      .clk_o(clk_minstret)
  );

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcycle_q <= 64'd0;
    end else begin
      mcycle_q <= wr_mcycle ? wdata : (mcycle_q + 64'd1);
    end
  end

  always @(posedge clk_minstret or negedge rst_ni) begin
    if (!rst_ni) begin
      minstret_q <= 64'd0;
    end else begin
      minstret_q <= wr_minstret ? wdata : (minstret_q + 64'd1);
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcounteren_cy_q <= 1'b0;
      mcounteren_ir_q <= 1'b0;
    end else if (wr_mcounteren) begin
      mcounteren_cy_q <= wdata[MCE_CY];
      mcounteren_ir_q <= wdata[MCE_IR];
    end
  end

  // ---------------------------------------------------------------- interrupts
  // The barrier event is sticky in mip bit 16; an event in the cycle of a
  // software write wins, so no arrival is lost.
  wire [63:0] pending = mip_rd & mie_en_q;
  wire        enabled = !priv_m_q || mie_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtip_q        <= 1'b0;
      msip_q        <= 1'b0;
      meip_q        <= 1'b0;
      bar_pend_q    <= 1'b0;
      irq_pending_o <= 1'b0;
      irq_code_o    <= 5'd0;
      wake_o        <= 1'b0;
    end else begin
      mtip_q <= mtip_i;
      msip_q <= msip_i;
      meip_q <= meip_i;
      if (barrier_evt_i) begin
        bar_pend_q <= 1'b1;
      end else if (wr_mip) begin
        bar_pend_q <= wdata[IRQ_BAR];
      end
      irq_pending_o <= (pending != 64'd0) && enabled;
      wake_o        <= (pending != 64'd0);
      if (pending[IRQ_MEI]) begin
        irq_code_o <= IRQ_MEI[4:0];
      end else if (pending[IRQ_MSI]) begin
        irq_code_o <= IRQ_MSI[4:0];
      end else if (pending[IRQ_MTI]) begin
        irq_code_o <= IRQ_MTI[4:0];
      end else begin
        irq_code_o <= IRQ_BAR[4:0];
      end
    end
  end

  // ---------------------------------------------------------------- PMP registers
  // A locked entry ignores writes, and so does the address below a locked
  // TOR entry. Each entry's configuration and address load through clock
  // gates of their own.
  genvar g;
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_pmp_reg
      localparam [11:0] ADDR_CSR = CSR_PMPADDR0 + g;
      wire            top_locked;
      wire            clk_cfg;
      wire            clk_addr;
      reg  [     7:0] cfg_q;
      reg  [PA_W-1:0] addr_q;

      if (g < ENTRIES - 1) begin : g_above
        assign top_locked = pmp_cfg[g+1][7] && (pmp_cfg[g+1][4:3] == A_TOR);
      end else begin : g_last
        assign top_locked = 1'b0;
      end

      nk_clk_gate u_cfg_gate (
          .clk_i(clk_i),
          .en_i (wb_write_i && (wb_addr_i == CSR_PMPCFG0) && !pmp_cfg[g][7]),
          .clk_o(clk_cfg)
      );

      nk_clk_gate u_addr_gate (
          .clk_i(clk_i),
          .en_i (wb_write_i && (wb_addr_i == ADDR_CSR) && !pmp_cfg[g][7] && !top_locked),
          .clk_o(clk_addr)
      );

      always @(posedge clk_cfg or negedge rst_ni) begin
        if (!rst_ni) begin
          cfg_q <= 8'd0;
        end else begin
          cfg_q <= cfg_legal[g];
        end
      end

      always @(posedge clk_addr or negedge rst_ni) begin
        if (!rst_ni) begin
          addr_q <= {PA_W{1'b0}};
        end else begin
          addr_q <= wdata[PA_W-1:0];
        end
      end

      assign pmp_cfg[g]  = cfg_q;
      assign pmp_addr[g] = addr_q;
    end
  endgenerate

  // NAPOT masks: bit k is set while address bits below k are all ones
  reg ones;

  always @(*) begin
    for (e_mask = 0; e_mask < ENTRIES; e_mask = e_mask + 1) begin
      ones = 1'b1;
      for (k = 0; k < PA_W; k = k + 1) begin
        pmp_mask_o[e_mask*PA_W+k] = ones;
        ones                      = ones & pmp_addr[e_mask][k];
      end
    end
  end

  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_pmp_out
      assign pmp_cfg_o[g*8+:8]        = pmp_cfg[g];
      assign pmp_addr_o[g*PA_W+:PA_W] = pmp_addr[g];
    end
  endgenerate

  // ---------------------------------------------------------------- outputs
  assign trap_target_o = (mtvec_vec_q && trap_intr_i) ?
                         ({mtvec_base_q, 2'b00} + {57'd0, trap_code_i, 2'b00}) :
                         {mtvec_base_q, 2'b00};
  assign mepc_o = {mepc_q, 2'b00};
  assign priv_m_o = priv_m_q;
  assign dpriv_m_o = mprv_q ? (mpp_q == PRV_M) : priv_m_q;
  assign vs_on_o = (vs_q != VS_OFF);
  assign tw_o = tw_q;

endmodule
