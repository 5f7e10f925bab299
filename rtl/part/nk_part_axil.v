// ============================================================================
// nk_part_axil.v : AXI4-Lite slave of the configuration port
// ============================================================================

module nk_part_axil (
    clk_i,
    rst_ni,
    s_axil_awaddr_i,
    s_axil_awprot_i,
    s_axil_awvalid_i,
    s_axil_awready_o,
    s_axil_wdata_i,
    s_axil_wstrb_i,
    s_axil_wvalid_i,
    s_axil_wready_o,
    s_axil_bresp_o,
    s_axil_bvalid_o,
    s_axil_bready_i,
    s_axil_araddr_i,
    s_axil_arprot_i,
    s_axil_arvalid_i,
    s_axil_arready_o,
    s_axil_rdata_o,
    s_axil_rresp_o,
    s_axil_rvalid_o,
    s_axil_rready_i,
    cr_valid_o,
    cr_write_o,
    cr_addr_o,
    cr_wdata_o,
    cr_wstrb_o,
    cr_ready_i,
    cr_rdata_i,
    cr_err_i
);

  `include "nk_addr.vh"
  `include "nk_cfg.vh"

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // Transaction states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WACC = 3'd1;
  localparam [2:0] ST_RACC = 3'd2;
  localparam [2:0] ST_BUSY = 3'd3;
  localparam [2:0] ST_WRSP = 3'd4;
  localparam [2:0] ST_RRSP = 3'd5;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_CSR_ADDR_W-1:0] s_axil_awaddr_i;
  input wire [2:0] s_axil_awprot_i;
  input wire s_axil_awvalid_i;
  output wire s_axil_awready_o;
  input wire [31:0] s_axil_wdata_i;
  input wire [3:0] s_axil_wstrb_i;
  input wire s_axil_wvalid_i;
  output wire s_axil_wready_o;
  output wire [1:0] s_axil_bresp_o;
  output wire s_axil_bvalid_o;
  input wire s_axil_bready_i;
  input wire [NK_CSR_ADDR_W-1:0] s_axil_araddr_i;
  input wire [2:0] s_axil_arprot_i;
  input wire s_axil_arvalid_i;
  output wire s_axil_arready_o;
  output wire [31:0] s_axil_rdata_o;
  output wire [1:0] s_axil_rresp_o;
  output wire s_axil_rvalid_o;
  input wire s_axil_rready_i;
  output wire cr_valid_o;
  output wire cr_write_o;
  output wire [NK_CSR_ADDR_W-1:0] cr_addr_o;
  output wire [31:0] cr_wdata_o;
  output wire [3:0] cr_wstrb_o;
  input wire cr_ready_i;
  input wire [31:0] cr_rdata_i;
  input wire cr_err_i;

  reg  [              2:0] state_q;
  reg                      write_q;
  reg  [NK_CSR_ADDR_W-1:0] addr_q;
  reg  [             31:0] wdata_q;
  reg  [              3:0] wstrb_q;
  reg  [             31:0] rdata_q;
  reg                      err_q;
  wire                     unused_bits;

  assign unused_bits = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // Ready is raised one cycle after both write channels (or the read
  // channel) are seen valid, so address and data handshake together.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      write_q <= 1'b0;
      err_q   <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (s_axil_awvalid_i && s_axil_wvalid_i) begin
            state_q <= ST_WACC;
          end else if (s_axil_arvalid_i) begin
            state_q <= ST_RACC;
          end
        end
        ST_WACC: begin
          state_q <= ST_BUSY;
          write_q <= 1'b1;
        end
        ST_RACC: begin
          state_q <= ST_BUSY;
          write_q <= 1'b0;
        end
        ST_BUSY: begin
          if (cr_ready_i) begin
            state_q <= write_q ? ST_WRSP : ST_RRSP;
            err_q   <= cr_err_i;
          end
        end
        ST_WRSP: begin
          if (s_axil_bready_i) begin
            state_q <= ST_IDLE;
          end
        end
        ST_RRSP: begin
          if (s_axil_rready_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk_i) begin
    if (state_q == ST_WACC) begin
      addr_q  <= {s_axil_awaddr_i[NK_CSR_ADDR_W-1:2], 2'b00};
      wdata_q <= s_axil_wdata_i;
      wstrb_q <= s_axil_wstrb_i;
    end
    if (state_q == ST_RACC) begin
      addr_q <= {s_axil_araddr_i[NK_CSR_ADDR_W-1:2], 2'b00};
    end
    if (state_q == ST_BUSY && cr_ready_i) begin
      rdata_q <= cr_err_i ? 32'd0 : cr_rdata_i;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign s_axil_awready_o = state_q == ST_WACC;
  assign s_axil_wready_o = state_q == ST_WACC;
  assign s_axil_arready_o = state_q == ST_RACC;
  assign s_axil_bvalid_o = state_q == ST_WRSP;
  assign s_axil_bresp_o = err_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rvalid_o = state_q == ST_RRSP;
  assign s_axil_rresp_o = err_q ? RESP_SLVERR : RESP_OKAY;
  assign s_axil_rdata_o = rdata_q;

  assign cr_valid_o = state_q == ST_BUSY;
  assign cr_write_o = write_q;
  assign cr_addr_o = addr_q;
  assign cr_wdata_o = wdata_q;
  assign cr_wstrb_o = wstrb_q;

endmodule
