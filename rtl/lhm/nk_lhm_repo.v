// ============================================================================
// nk_lhm_repo.v : pattern repository RAM, image check and port arbitration
// ============================================================================

module nk_lhm_repo (
    clk_i,
    rst_ni,
    sq_re_i,
    sq_addr_i,
    rdata_o,
    cf_valid_i,
    cf_write_i,
    cf_addr_i,
    cf_wdata_i,
    cf_ready_o,
    ck_start_i,
    ck_count_i,
    ck_status_o,
    ck_ok_o
);

  `include "nk_lane.vh"
  `include "nk_lhm.vh"

  localparam END_W = NK_LHM_PADDR_W + 1;

  // Image check states
  localparam [1:0] CK_IDLE = 2'd0;
  localparam [1:0] CK_READ = 2'd1;
  localparam [1:0] CK_EVAL = 2'd2;

  input wire clk_i;
  input wire rst_ni;
  input wire sq_re_i;
  input wire [NK_LHM_PADDR_W-1:0] sq_addr_i;
  output wire [63:0] rdata_o;
  input wire cf_valid_i;
  input wire cf_write_i;
  input wire [NK_LHM_PADDR_W-1:0] cf_addr_i;
  input wire [63:0] cf_wdata_i;
  output reg cf_ready_o;
  input wire ck_start_i;
  input wire [NK_LHM_PIDX_W-1:0] ck_count_i;
  output wire [31:0] ck_status_o;
  output wire ck_ok_o;

  // ==========================================================================
  // Image check
  // ==========================================================================

  // ---------------------------------------------------------------- operations nk_vseq issues
  // Only an operation, element width and part that nk_vseq issues has a
  // result that the instruction set defines. Divides are refused too,
  // because the lane never runs them.
  function automatic issued;
    input [NK_PAT_CTRL_W-1:0] ctrl;
    reg [NK_LN_OP_W-1:0] op;
    reg [NK_SEW_W-1:0] sew;
    reg [NK_LN_PART_W-1:0] part;
    begin
      op   = ctrl[NK_PAT_OP+:NK_LN_OP_W];
      sew  = ctrl[NK_PAT_SEW+:NK_SEW_W];
      part = ctrl[NK_PAT_PART+:NK_LN_PART_W];
      if (ctrl[NK_PAT_UNIT]) begin
        if ((op == NK_MAC_MUL) || ((op >= NK_MAC_MACC) && (op <= NK_MAC_NMSUB))) begin
          issued = part == 3'd0;
        end else if (op <= NK_MAC_SMUL) begin
          issued = (part == 3'd0) && (sew != NK_SEW_64);
        end else begin
          issued = 1'b0;
        end
      end else if ((op <= NK_ALU_SGT) || ((op >= NK_ALU_SADDU) && (op <= NK_ALU_SSRA)) ||
                   ((op >= NK_ALU_MAND) && (op <= NK_ALU_REDMAX) &&
                    ((op <= NK_ALU_MXNOR) || (op >= NK_ALU_REDSUM)))) begin
        issued = part == 3'd0;
      end else if (((op >= NK_ALU_WADDU) && (op <= NK_ALU_WSUBW)) || (op == NK_ALU_NSRL) ||
                   (op == NK_ALU_NSRA) || (op == NK_ALU_NCLIPU) || (op == NK_ALU_NCLIP) ||
                   (op == NK_ALU_WREDSUMU) || (op == NK_ALU_WREDSUM)) begin
        issued = (part <= 3'd1) && (sew != NK_SEW_64);
      end else if ((op == NK_ALU_ZEXT2) || (op == NK_ALU_SEXT2)) begin
        issued = (part <= 3'd1) && (sew >= NK_SEW_16);
      end else if ((op == NK_ALU_ZEXT4) || (op == NK_ALU_SEXT4)) begin
        issued = (part <= 3'd3) && (sew >= NK_SEW_32);
      end else if ((op == NK_ALU_ZEXT8) || (op == NK_ALU_SEXT8)) begin
        issued = sew == NK_SEW_64;
      end else begin
        issued = 1'b0;
      end
    end
  endfunction

  // Every control word names its own index and the image's pattern count.
  // The check follows the control words from word 0 for PAT_COUNT patterns,
  // two cycles each, so a count that differs from the image is found before
  // any visit reads the repository.
  reg  [             1:0] ck_q;
  reg  [NK_LHM_PIDX_W-1:0] ck_index_q;
  reg  [NK_LHM_PADDR_W-1:0] ck_addr_q;
  reg                      ck_ok_q;
  reg                      ck_bad_q;
  reg                      ck_refused_q;

  wire [             3:0] ck_len = 4'd2 + {3'd0, rdata_o[NK_PAT_HAS_A]} + {3'd0, rdata_o[NK_PAT_HAS_B]} +
                                   {3'd0, rdata_o[NK_PAT_HAS_C]} + {3'd0, rdata_o[NK_PAT_HAS_D]} +
                                   {3'd0, rdata_o[NK_PAT_HAS_E1]} + {3'd0, rdata_o[NK_PAT_HAS_F]};
  wire [       END_W-1:0] ck_end = {1'b0, ck_addr_q} + {{(END_W - 4) {1'b0}}, ck_len};
  wire                     ck_fits = ck_end <= NK_LHM_REPO_WORDS[END_W-1:0];
  wire                     ck_match = (rdata_o[NK_PAT_INDEX_LSB+:NK_LHM_PIDX_W] == ck_index_q) &&
                                      (rdata_o[NK_PAT_COUNT_LSB+:NK_LHM_PIDX_W] == ck_count_i);
  wire                     ck_issued = issued(rdata_o[NK_PAT_CTRL_W-1:0]);
  wire                     ck_last = ck_index_q == ck_count_i - 1'b1;
  wire                     ck_re = ck_q == CK_READ;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ck_q         <= CK_IDLE;
      ck_ok_q      <= 1'b0;
      ck_bad_q     <= 1'b0;
      ck_refused_q <= 1'b0;
      ck_index_q   <= {NK_LHM_PIDX_W{1'b0}};
      ck_addr_q    <= {NK_LHM_PADDR_W{1'b0}};
    end else if (ck_start_i) begin
      // A new count restarts the check, also in the middle of one
      ck_ok_q      <= 1'b0;
      ck_bad_q     <= 1'b0;
      ck_refused_q <= 1'b0;
      ck_index_q   <= {NK_LHM_PIDX_W{1'b0}};
      ck_addr_q    <= {NK_LHM_PADDR_W{1'b0}};
      ck_q         <= (ck_count_i == {NK_LHM_PIDX_W{1'b0}}) ? CK_IDLE : CK_READ;
    end else begin
      case (ck_q)
        CK_IDLE: begin
        end
        CK_READ: ck_q <= CK_EVAL;
        default: begin
          if (!ck_match || !ck_fits || !ck_issued) begin
            ck_bad_q     <= 1'b1;
            ck_refused_q <= ck_match && ck_fits;
            ck_q         <= CK_IDLE;
          end else if (ck_last) begin
            ck_ok_q <= 1'b1;
            ck_q    <= CK_IDLE;
          end else begin
            ck_index_q <= ck_index_q + 1'b1;
            ck_addr_q  <= ck_end[NK_LHM_PADDR_W-1:0];
            ck_q       <= CK_READ;
          end
        end
      endcase
    end
  end

  assign ck_ok_o = ck_ok_q;
  assign ck_status_o = {
    7'd0,
    ck_bad_q ? ck_addr_q : {NK_LHM_PADDR_W{1'b0}},
    ck_bad_q ? ck_index_q : {NK_LHM_PIDX_W{1'b0}},
    4'd0,
    ck_refused_q,
    ck_bad_q,
    ck_ok_q,
    ck_q != CK_IDLE
  };

  // ==========================================================================
  // Port
  // ==========================================================================

  // The sequencer and the check own the port; a register access takes a
  // free cycle and is answered in the next one, with read data.
  wire cf_go = cf_valid_i && !sq_re_i && !ck_re && !cf_ready_o;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cf_ready_o <= 1'b0;
    end else begin
      cf_ready_o <= cf_go;
    end
  end

  nk_ram_sp #(
      .DEPTH(NK_LHM_REPO_WORDS),
      .WIDTH(64)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (sq_re_i || ck_re || cf_go),
      .we_i   (cf_go && cf_write_i),
      .addr_i (sq_re_i ? sq_addr_i : (ck_re ? ck_addr_q : cf_addr_i)),
      .wdata_i(cf_wdata_i),
      .rdata_o(rdata_o)
  );

endmodule
