// ============================================================================
// nk_core_ex.v : core EX stage, branches, ALU and multiply/divide
// ============================================================================

module nk_core_ex (
    clk_i,
    rst_ni,
    flush_i,
    id_go_i,
    mem_ready_i,
    id_pc_i,
    id_insn_i,
    id_ctl_i,
    id_wr_i,
    id_rd_i,
    id_slow_i,
    id_async_i,
    id_rs1_i,
    id_rs2_i,
    id_src1_i,
    id_src2_i,
    id_imm_i,
    id_alu_fn_i,
    id_alu_alt_i,
    id_alu_word_i,
    id_a_pc_i,
    id_a_zero_i,
    id_b_imm_i,
    id_branch_i,
    id_jal_i,
    id_jalr_i,
    id_mul_i,
    id_div_i,
    id_md_fn_i,
    id_pred_i,
    id_count_i,
    id_exc_i,
    id_cause_i,
    mem_result_i,
    wb_result_i,
    due_data_i,
    mul_s2_en_i,
    mul_result_o,
    ex_valid_o,
    ex_wr_o,
    ex_rd_o,
    ex_slow_o,
    ex_async_o,
    ex_branch_o,
    ex_jalr_o,
    ex_go_o,
    ex_ready_o,
    redirect_o,
    redirect_pc_o,
    bht_we_o,
    bht_index_o,
    bht_count_o,
    ex_pc_o,
    ex_insn_o,
    ex_ctl_o,
    ex_result_o,
    ex_data_o,
    ex_exc_o,
    ex_cause_o
);

  `include "nk_core.vh"

  localparam BHT_W = 9;

  input wire clk_i;
  input wire rst_ni;
  input wire flush_i;
  input wire id_go_i;
  input wire mem_ready_i;
  input wire [63:0] id_pc_i;
  input wire [31:0] id_insn_i;
  input wire [NK_CTL_W-1:0] id_ctl_i;
  input wire id_wr_i;
  input wire [4:0] id_rd_i;
  input wire id_slow_i;
  input wire id_async_i;
  input wire [63:0] id_rs1_i;
  input wire [63:0] id_rs2_i;
  input wire [1:0] id_src1_i;
  input wire [1:0] id_src2_i;
  input wire [31:0] id_imm_i;
  input wire [2:0] id_alu_fn_i;
  input wire id_alu_alt_i;
  input wire id_alu_word_i;
  input wire id_a_pc_i;
  input wire id_a_zero_i;
  input wire id_b_imm_i;
  input wire id_branch_i;
  input wire id_jal_i;
  input wire id_jalr_i;
  input wire id_mul_i;
  input wire id_div_i;
  input wire [1:0] id_md_fn_i;
  input wire id_pred_i;
  input wire [1:0] id_count_i;
  input wire id_exc_i;
  input wire [4:0] id_cause_i;
  input wire [63:0] mem_result_i;
  input wire [63:0] wb_result_i;
  input wire [63:0] due_data_i;
  input wire mul_s2_en_i;
  output wire [63:0] mul_result_o;
  output wire ex_valid_o;
  output wire ex_wr_o;
  output wire [4:0] ex_rd_o;
  output wire ex_slow_o;
  output wire ex_async_o;
  output wire ex_branch_o;
  output wire ex_jalr_o;
  output wire ex_go_o;
  output wire ex_ready_o;
  output wire redirect_o;
  output wire [63:0] redirect_pc_o;
  output reg bht_we_o;
  output reg [BHT_W-1:0] bht_index_o;
  output reg [1:0] bht_count_o;
  output wire [63:0] ex_pc_o;
  output wire [31:0] ex_insn_o;
  output wire [NK_CTL_W-1:0] ex_ctl_o;
  output reg [63:0] ex_result_o;
  output wire [63:0] ex_data_o;
  output reg ex_exc_o;
  output reg [4:0] ex_cause_o;

  // ---------------------------------------------------------------- stage registers
  reg                 ex_valid_q;
  reg                 ex_wr_q;
  reg  [         4:0] ex_rd_q;
  reg                 ex_slow_q;
  reg                 ex_async_q;
  reg  [NK_CTL_W-1:0] ex_ctl_q;
  reg  [         1:0] ex_src1_q;
  reg  [         1:0] ex_src2_q;
  reg  [         2:0] ex_alu_fn_q;
  reg                 ex_alu_alt_q;
  reg                 ex_alu_word_q;
  reg                 ex_a_pc_q;
  reg                 ex_a_zero_q;
  reg                 ex_b_imm_q;
  reg                 ex_branch_q;
  reg                 ex_jal_q;
  reg                 ex_jalr_q;
  reg                 ex_mul_q;
  reg                 ex_div_q;
  reg  [         1:0] ex_md_fn_q;
  reg                 ex_pred_q;
  reg  [         1:0] ex_count_q;
  reg                 ex_exc_q;
  reg  [         4:0] ex_cause_q;
  reg                 ex_redirect_done_q;
  reg                 ex_divide_started_q;
  reg  [        63:0] ex_pc_q;
  reg  [        31:0] ex_insn_q;
  reg  [        63:0] ex_rs1_q;
  reg  [        63:0] ex_rs2_q;
  reg  [        31:0] ex_imm_q;

  wire                ex_load = ex_ctl_q[NK_CTL_LOAD];
  wire                ex_store = ex_ctl_q[NK_CTL_STORE];
  wire                ex_amo = ex_ctl_q[NK_CTL_AMO];
  wire [         4:0] ex_amo_fn = ex_ctl_q[NK_CTL_AMO_FN_LSB+:5];
  wire [         1:0] ex_size = ex_ctl_q[NK_CTL_SIZE_LSB+:2];
  wire                ex_go;
  wire                ex_ready;
  wire                ex_redirect;

  // ---------------------------------------------------------------- operands
  wire [        63:0] mem_result_q = mem_result_i;
  wire [        63:0] wb_result_q = wb_result_i;
  wire [        63:0] due_data = due_data_i;
  reg  [        63:0] ex_op1;
  reg  [        63:0] ex_op2;
  reg  [        63:0] ex_slow1;
  reg  [        63:0] ex_slow2;

  // Branches, JALR, the multiplier and the divider never take a load result
  // in its return cycle (ID holds them back), so their operands leave out
  // that source and the tile-port response stays off their paths.
  always @(*) begin
    case (ex_src1_q)
      SRC_MEM: ex_slow1 = mem_result_q;
      SRC_WB:  ex_slow1 = wb_result_q;
      default: ex_slow1 = ex_rs1_q;
    endcase
    case (ex_src2_q)
      SRC_MEM: ex_slow2 = mem_result_q;
      SRC_WB:  ex_slow2 = wb_result_q;
      default: ex_slow2 = ex_rs2_q;
    endcase
    ex_op1 = (ex_src1_q == SRC_LD) ? due_data : ex_slow1;
    ex_op2 = (ex_src2_q == SRC_LD) ? due_data : ex_slow2;
  end

  wire [63:0] alu_a = ex_a_zero_q ? 64'd0 : ex_a_pc_q ? ex_pc_q : ex_op1;
  wire [63:0] alu_b = ex_b_imm_q ? {{32{ex_imm_q[31]}}, ex_imm_q} : ex_op2;
  wire [63:0] alu_result;
  wire        br_taken;

  nk_core_alu u_alu (
      .fn_i       (ex_alu_fn_q),
      .alt_i      (ex_alu_alt_q),
      .word_i     (ex_alu_word_q),
      .a_i        (alu_a),
      .b_i        (alu_b),
      .result_o   (alu_result),
      .cmp_a_i    (ex_slow1),
      .cmp_b_i    (ex_slow2),
      .cmp_fn_i   (ex_insn_q[14:12]),
      .cmp_taken_o(br_taken)
  );

  // ---------------------------------------------------------------- branch resolution
  // The ALU adds the branch or JAL target (PC plus offset) and the JALR
  // target (rs1 plus offset); neither instruction has another use for it.
  wire [63:0] ex_target = alu_result;
  wire [63:0] ex_link = {ex_pc_q[63:2] + 62'd1, ex_pc_q[1:0]};
  wire [63:0] jalr_target = alu_result & ~64'd1;
  wire        br_misalign = ex_branch_q && br_taken && ex_target[1];
  wire        jr_misalign = ex_jalr_q && jalr_target[1];
  wire        br_wrong = ex_branch_q && (br_taken != ex_pred_q) && !br_misalign;

  assign ex_redirect   = ex_valid_q && !ex_exc_q && !ex_redirect_done_q &&
                         (br_wrong || (ex_jalr_q && !jr_misalign));
  assign redirect_pc_o = ex_jalr_q ? jalr_target : (br_taken ? ex_target : ex_link);

  // ---------------------------------------------------------------- memory address checks
  reg ex_addr_misalign;

  always @(*) begin
    case (ex_size)
      2'd0:    ex_addr_misalign = 1'b0;
      2'd1:    ex_addr_misalign = alu_result[0];
      2'd2:    ex_addr_misalign = (alu_result[1:0] != 2'b00);
      default: ex_addr_misalign = (alu_result[2:0] != 3'b000);
    endcase
  end

  wire ex_lr = ex_amo && (ex_amo_fn == AMO_LR);
  wire ex_mem_misalign = (ex_load || ex_store || ex_amo) && ex_addr_misalign;

  always @(*) begin
    ex_exc_o   = ex_exc_q;
    ex_cause_o = ex_cause_q;
    if (!ex_exc_q) begin
      if (br_misalign || jr_misalign) begin
        ex_exc_o   = 1'b1;
        ex_cause_o = EXC_INSN_MISALIGN;
      end else if (ex_mem_misalign) begin
        ex_exc_o   = 1'b1;
        ex_cause_o = (ex_load || ex_lr) ? EXC_LOAD_MISALIGN : EXC_STORE_MISALIGN;
      end
    end
  end

  // ---------------------------------------------------------------- divider
  wire        div_busy;
  wire        div_done;
  wire [63:0] div_result;
  wire        div_start = ex_valid_q && ex_div_q && !ex_exc_q && !div_busy && !ex_divide_started_q;

  nk_core_div u_div (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (div_start),
      .kill_i  (flush_i),
      .ack_i   (ex_go),
      .fn_i    (ex_md_fn_q),
      .word_i  (ex_alu_word_q),
      .a_i     (ex_slow1),
      .b_i     (ex_slow2),
      .busy_o  (div_busy),
      .done_o  (div_done),
      .result_o(div_result)
  );

  // ---------------------------------------------------------------- multiplier
  // Stage 1 runs in EX, stage 2 in MEM and the result is ready in WB.
  nk_core_mul u_mul (
      .clk_i   (clk_i),
      .s1_en_i (ex_go && ex_mul_q),
      .s2_en_i (mul_s2_en_i),
      .fn_i    (ex_md_fn_q),
      .word_i  (ex_alu_word_q),
      .a_i     (ex_slow1),
      .b_i     (ex_slow2),
      .result_o(mul_result_o)
  );

  // ---------------------------------------------------------------- result and advance
  always @(*) begin
    if (br_misalign || (ex_exc_q && (ex_cause_q == EXC_INSN_MISALIGN))) begin
      ex_result_o = ex_target;
    end else if (jr_misalign) begin
      ex_result_o = jalr_target;
    end else if (ex_jal_q || ex_jalr_q) begin
      ex_result_o = ex_link;
    end else if (ex_div_q) begin
      ex_result_o = div_result;
    end else begin
      ex_result_o = alu_result;
    end
  end

  wire ex_done = !ex_div_q || ex_exc_q || div_done;

  assign ex_go    = ex_valid_q && ex_done && mem_ready_i;
  assign ex_ready = !ex_valid_q || ex_go;

  // ---------------------------------------------------------------- branch history update
  wire [1:0] bht_up = (ex_count_q == 2'b11) ? 2'b11 : (ex_count_q + 2'b01);
  wire [1:0] bht_down = (ex_count_q == 2'b00) ? 2'b00 : (ex_count_q - 2'b01);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bht_we_o    <= 1'b0;
      bht_index_o <= {BHT_W{1'b0}};
      bht_count_o <= 2'b00;
    end else begin
      bht_we_o    <= ex_go && ex_branch_q && !ex_exc_q && !flush_i;
      bht_index_o <= ex_pc_q[BHT_W+1:2];
      bht_count_o <= br_taken ? bht_up : bht_down;
    end
  end

  // ---------------------------------------------------------------- ID to EX register
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q          <= 1'b0;
      ex_wr_q             <= 1'b0;
      ex_rd_q             <= 5'd0;
      ex_slow_q           <= 1'b0;
      ex_async_q          <= 1'b0;
      ex_ctl_q            <= {NK_CTL_W{1'b0}};
      ex_src1_q           <= SRC_RF;
      ex_src2_q           <= SRC_RF;
      ex_alu_fn_q         <= 3'd0;
      ex_alu_alt_q        <= 1'b0;
      ex_alu_word_q       <= 1'b0;
      ex_a_pc_q           <= 1'b0;
      ex_a_zero_q         <= 1'b0;
      ex_b_imm_q          <= 1'b0;
      ex_branch_q         <= 1'b0;
      ex_jal_q            <= 1'b0;
      ex_jalr_q           <= 1'b0;
      ex_mul_q            <= 1'b0;
      ex_div_q            <= 1'b0;
      ex_md_fn_q          <= 2'd0;
      ex_pred_q           <= 1'b0;
      ex_count_q          <= 2'd0;
      ex_exc_q            <= 1'b0;
      ex_cause_q          <= 5'd0;
      ex_redirect_done_q  <= 1'b0;
      ex_divide_started_q <= 1'b0;
    end else if (flush_i) begin
      ex_valid_q          <= 1'b0;
      ex_redirect_done_q  <= 1'b0;
      ex_divide_started_q <= 1'b0;
    end else if (ex_ready) begin
      ex_valid_q          <= id_go_i && !ex_redirect;
      ex_wr_q             <= id_wr_i;
      ex_rd_q             <= id_rd_i;
      ex_slow_q           <= id_slow_i;
      ex_async_q          <= id_async_i;
      ex_ctl_q            <= id_ctl_i;
      ex_src1_q           <= id_src1_i;
      ex_src2_q           <= id_src2_i;
      ex_alu_fn_q         <= id_alu_fn_i;
      ex_alu_alt_q        <= id_alu_alt_i;
      ex_alu_word_q       <= id_alu_word_i;
      ex_a_pc_q           <= id_a_pc_i;
      ex_a_zero_q         <= id_a_zero_i;
      ex_b_imm_q          <= id_b_imm_i;
      ex_branch_q         <= id_branch_i;
      ex_jal_q            <= id_jal_i;
      ex_jalr_q           <= id_jalr_i;
      ex_mul_q            <= id_mul_i;
      ex_div_q            <= id_div_i;
      ex_md_fn_q          <= id_md_fn_i;
      ex_pred_q           <= id_pred_i;
      ex_count_q          <= id_count_i;
      ex_exc_q            <= id_exc_i;
      ex_cause_q          <= id_cause_i;
      ex_redirect_done_q  <= 1'b0;
      ex_divide_started_q <= 1'b0;
    end else begin
      ex_src1_q <= SRC_RF;
      ex_src2_q <= SRC_RF;
      if (ex_redirect) begin
        ex_redirect_done_q <= 1'b1;
      end
      if (div_start) begin
        ex_divide_started_q <= 1'b1;
      end
    end
  end

  // The operand and PC registers hold data that is valid only with
  // ex_valid_q, so they are not reset. Held in EX, an instruction captures
  // its forwarded operands, because their producers may move on first.
  wire clk_take;

  nk_clk_gate u_take_gate (
      .clk_i(clk_i),
      .en_i (ex_ready),
      .clk_o(clk_take)
  );

  always @(posedge clk_take) begin
    ex_pc_q   <= id_pc_i;
    ex_insn_q <= id_insn_i;
    ex_imm_q  <= id_imm_i;
  end

  always @(posedge clk_i) begin
    if (ex_ready) begin
      ex_rs1_q <= id_rs1_i;
      ex_rs2_q <= id_rs2_i;
    end else begin
      ex_rs1_q <= ex_op1;
      ex_rs2_q <= ex_op2;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign ex_valid_o  = ex_valid_q;
  assign ex_wr_o     = ex_wr_q;
  assign ex_rd_o     = ex_rd_q;
  assign ex_slow_o   = ex_slow_q;
  assign ex_async_o  = ex_async_q;
  assign ex_branch_o = ex_branch_q;
  assign ex_jalr_o   = ex_jalr_q;
  assign ex_go_o     = ex_go;
  assign ex_ready_o  = ex_ready;
  assign redirect_o  = ex_redirect;
  assign ex_pc_o     = ex_pc_q;
  assign ex_insn_o   = ex_insn_q;
  assign ex_ctl_o    = ex_ctl_q;
  assign ex_data_o   = ex_op2;

endmodule
