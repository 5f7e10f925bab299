// ============================================================================
// nk_part_regs.v : configuration register decode and control registers
// ============================================================================

module nk_part_regs (
    clk_i,
    rst_ni,
    cr_valid_i,
    cr_write_i,
    cr_addr_i,
    cr_wdata_i,
    cr_wstrb_i,
    cr_ready_o,
    cr_rdata_o,
    cr_err_o,
    tbl_hit_i,
    tbl_rdata_i,
    tbl_we_o,
    commit_busy_i,
    mtime_i,
    mtime_we_o,
    mtime_hi_o,
    prescale_o,
    irq_status_i,
    irq_clear_o,
    irq_enable_o,
    safe_enable_o,
    err_count_i,
    err_dropped_i,
    err_kind_i,
    err_op_i,
    err_node_i,
    err_part_i,
    err_addr_i,
    err_pop_o,
    barrier_mask_i,
    barrier_we_o,
    fetch_en_o,
    boot_addr_o,
    lhm_reg_valid_o,
    lhm_reg_write_o,
    lhm_reg_addr_o,
    lhm_reg_wdata_o,
    lhm_reg_wstrb_o,
    lhm_reg_ready_i,
    lhm_reg_rdata_i,
    lhm_reg_err_i
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"
  `include "nk_cfg.vh"

  localparam [NK_PADDR_W-1:0] BOOT_RESET = NK_DRAM_BASE;
  localparam BOOT_LO_W = 30;
  localparam BOOT_HI_W = NK_PADDR_W - 32;

  input wire clk_i;
  input wire rst_ni;
  input wire cr_valid_i;
  input wire cr_write_i;
  input wire [NK_CSR_ADDR_W-1:0] cr_addr_i;
  input wire [31:0] cr_wdata_i;
  input wire [3:0] cr_wstrb_i;
  output wire cr_ready_o;
  output wire [31:0] cr_rdata_o;
  output wire cr_err_o;
  input wire tbl_hit_i;
  input wire [31:0] tbl_rdata_i;
  output wire tbl_we_o;
  input wire commit_busy_i;
  input wire [63:0] mtime_i;
  output wire mtime_we_o;
  output wire mtime_hi_o;
  output wire [31:0] prescale_o;
  input wire [NK_IRQ_SRCS-1:0] irq_status_i;
  output wire [NK_IRQ_SRCS-2:0] irq_clear_o;
  output wire [NK_IRQ_SRCS-1:0] irq_enable_o;
  output wire [NK_IRQ_SRCS-1:0] safe_enable_o;
  input wire [3:0] err_count_i;
  input wire [7:0] err_dropped_i;
  input wire [NK_ERR_KIND_W-1:0] err_kind_i;
  input wire [NK_OP_W-1:0] err_op_i;
  input wire [NK_NODE_W-1:0] err_node_i;
  input wire [NK_PART_W-1:0] err_part_i;
  input wire [NK_PADDR_W-1:0] err_addr_i;
  output wire err_pop_o;
  input wire [NK_BARRIERS*NK_HARTS-1:0] barrier_mask_i;
  output wire barrier_we_o;
  output wire [NK_HARTS-1:0] fetch_en_o;
  output wire [NK_HARTS*NK_PADDR_W-1:0] boot_addr_o;
  output wire lhm_reg_valid_o;
  output wire lhm_reg_write_o;
  output wire [NK_CSR_ADDR_W-1:0] lhm_reg_addr_o;
  output wire [31:0] lhm_reg_wdata_o;
  output wire [3:0] lhm_reg_wstrb_o;
  input wire lhm_reg_ready_i;
  input wire [31:0] lhm_reg_rdata_i;
  input wire lhm_reg_err_i;

  reg  [   NK_HARTS-1:0] fetch_en_q;
  reg  [           31:0] prescale_q;
  reg  [NK_IRQ_SRCS-1:0] irq_enable_q;
  reg  [NK_IRQ_SRCS-1:0] safe_enable_q;
  reg  [  BOOT_LO_W-1:0] boot_lo_q     [0:NK_HARTS-1];
  reg  [  BOOT_HI_W-1:0] boot_hi_q     [0:NK_HARTS-1];
  reg                    ack_q;
  reg  [           31:0] rdata_q;
  reg                    err_q;

  // ==========================================================================
  // Decode
  // ==========================================================================

  wire                   is_lhm;
  wire                   is_table;
  wire                   is_barrier;
  wire                   is_boot;
  wire [            2:0] barrier_group;
  wire [  NK_HART_W-1:0] boot_hart;
  reg                    local_hit;
  reg  [           31:0] local_rdata;
  reg  [           31:0] old_image;
  reg  [           31:0] new_image;

  assign is_lhm        = cr_addr_i >= NK_CR_LHM_BASE;
  assign is_table      = (cr_addr_i >= NK_CR_TILE_PART) && (cr_addr_i < NK_CR_ACTIVE + 16'h1000);
  assign is_barrier    = cr_addr_i[15:5] == NK_CR_BARRIER_MASK[15:5];
  assign is_boot       = cr_addr_i[15:7] == NK_CR_BOOT_ADDR[15:7];
  assign barrier_group = cr_addr_i[4:2];
  assign boot_hart     = cr_addr_i[6:3];

  always @(*) begin : decode
    integer b;
    local_hit   = 1'b1;
    local_rdata = 32'd0;
    if (is_table) begin
      local_hit   = tbl_hit_i;
      local_rdata = tbl_rdata_i;
    end else if (is_barrier) begin
      local_rdata[NK_HARTS-1:0] = barrier_mask_i[barrier_group*NK_HARTS+:NK_HARTS];
    end else if (is_boot) begin
      if (cr_addr_i[2]) begin
        local_rdata[BOOT_HI_W-1:0] = boot_hi_q[boot_hart];
      end else begin
        local_rdata = {boot_lo_q[boot_hart], 2'b00};
      end
    end else begin
      case (cr_addr_i)
        NK_CR_ID:          local_rdata = NK_ID_VALUE;
        NK_CR_STATUS:      local_rdata[0] = commit_busy_i;
        NK_CR_FETCH_EN:    local_rdata[NK_HARTS-1:0] = fetch_en_q;
        NK_CR_PRESCALE:    local_rdata = prescale_q;
        NK_CR_MTIME_LO:    local_rdata = mtime_i[31:0];
        NK_CR_MTIME_HI:    local_rdata = mtime_i[63:32];
        NK_CR_IRQ_STATUS:  local_rdata[NK_IRQ_SRCS-1:0] = irq_status_i;
        NK_CR_IRQ_ENABLE:  local_rdata[NK_IRQ_SRCS-1:0] = irq_enable_q;
        NK_CR_SAFE_ENABLE: local_rdata[NK_IRQ_SRCS-1:0] = safe_enable_q;
        NK_CR_ERR_STATUS:  local_rdata = {16'd0, err_dropped_i, 4'd0, err_count_i};
        NK_CR_ERR_INFO: begin
          if (err_count_i != 4'd0) begin
            local_rdata[12:0] = {err_part_i, err_node_i, err_op_i, err_kind_i};
          end
        end
        NK_CR_ERR_ADDR_LO: begin
          if (err_count_i != 4'd0) begin
            local_rdata = err_addr_i[31:0];
          end
        end
        NK_CR_ERR_ADDR_HI: begin
          if (err_count_i != 4'd0) begin
            local_rdata[NK_PADDR_W-33:0] = err_addr_i[NK_PADDR_W-1:32];
          end
        end
        NK_CR_ERR_POP:     local_rdata = 32'd0;
        default:           local_hit = 1'b0;
      endcase
    end

    // Byte strobes apply to the read-write image of the register
    old_image = local_rdata;
    for (b = 0; b < 4; b = b + 1) begin
      new_image[b*8+:8] = cr_wstrb_i[b] ? cr_wdata_i[b*8+:8] : old_image[b*8+:8];
    end
  end

  // ==========================================================================
  // Access sequencing
  // ==========================================================================

  wire start;
  wire wr_fire;

  assign start   = cr_valid_i && !ack_q;
  assign wr_fire = start && cr_write_i && !is_lhm && local_hit;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
    end else if (start && is_lhm) begin
      if (lhm_reg_ready_i) begin
        ack_q <= 1'b1;
        err_q <= lhm_reg_err_i;
      end
    end else if (start) begin
      ack_q <= 1'b1;
      err_q <= !local_hit;
    end else begin
      ack_q <= 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (start) begin
      rdata_q <= is_lhm ? lhm_reg_rdata_i : (local_hit ? local_rdata : 32'd0);
    end
  end

  assign cr_ready_o = ack_q;
  assign cr_rdata_o = rdata_q;
  assign cr_err_o = err_q;

  assign lhm_reg_valid_o = start && is_lhm;
  assign lhm_reg_write_o = cr_write_i;
  assign lhm_reg_addr_o = cr_addr_i;
  assign lhm_reg_wdata_o = cr_wdata_i;
  assign lhm_reg_wstrb_o = cr_wstrb_i;

  // ==========================================================================
  // Control registers
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin : control_regs
    integer h;
    if (!rst_ni) begin
      fetch_en_q    <= {NK_HARTS{1'b0}};
      prescale_q    <= 32'd0;
      irq_enable_q  <= {NK_IRQ_SRCS{1'b0}};
      safe_enable_q <= {NK_IRQ_SRCS{1'b0}};
      for (h = 0; h < NK_HARTS; h = h + 1) begin
        boot_lo_q[h] <= BOOT_RESET[31:2];
        boot_hi_q[h] <= BOOT_RESET[NK_PADDR_W-1:32];
      end
    end else if (wr_fire) begin
      if (is_boot) begin
        if (cr_addr_i[2]) begin
          boot_hi_q[boot_hart] <= new_image[BOOT_HI_W-1:0];
        end else begin
          boot_lo_q[boot_hart] <= new_image[31:2];
        end
      end else begin
        case (cr_addr_i)
          NK_CR_FETCH_EN:    fetch_en_q <= new_image[NK_HARTS-1:0];
          NK_CR_PRESCALE:    prescale_q <= new_image;
          NK_CR_IRQ_ENABLE:  irq_enable_q <= new_image[NK_IRQ_SRCS-1:0];
          NK_CR_SAFE_ENABLE: safe_enable_q <= new_image[NK_IRQ_SRCS-1:0];
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------- write pulses
  assign tbl_we_o = wr_fire && is_table;
  assign barrier_we_o = wr_fire && is_barrier;
  assign mtime_we_o = wr_fire && (cr_addr_i == NK_CR_MTIME_LO || cr_addr_i == NK_CR_MTIME_HI);
  assign mtime_hi_o = cr_addr_i == NK_CR_MTIME_HI;
  assign err_pop_o = wr_fire && (cr_addr_i == NK_CR_ERR_POP);
  assign irq_clear_o  = (wr_fire && cr_addr_i == NK_CR_IRQ_STATUS && cr_wstrb_i[0]) ?
                        cr_wdata_i[NK_IRQ_SRCS-1:1] : {(NK_IRQ_SRCS - 1) {1'b0}};

  // ---------------------------------------------------------------- outputs
  genvar g;
  generate
    for (g = 0; g < NK_HARTS; g = g + 1) begin : g_boot
      assign boot_addr_o[g*NK_PADDR_W+:NK_PADDR_W] = {boot_hi_q[g], boot_lo_q[g], 2'b00};
    end
  endgenerate

  assign fetch_en_o    = fetch_en_q;
  assign prescale_o    = prescale_q;
  assign irq_enable_o  = irq_enable_q;
  assign safe_enable_o = safe_enable_q;

endmodule
