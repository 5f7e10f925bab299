// ============================================================================
// nk_vseq_vset.v : vsetvl, vsetvli and vsetivli
// ============================================================================

module nk_vseq_vset (
    insn_i,
    rs1_i,
    rs2_i,
    vtype_sew_i,
    vtype_lmul_i,
    vill_i,
    vl_i,
    vset_vtype_o,
    vset_vill_o,
    vset_vl_o
);

  `include "nk_vec.vh"

  input wire [31:0] insn_i;
  input wire [63:0] rs1_i;
  input wire [63:0] rs2_i;
  input wire [1:0] vtype_sew_i;
  input wire [2:0] vtype_lmul_i;
  input wire vill_i;
  input wire [NK_VL_W-1:0] vl_i;
  output reg [7:0] vset_vtype_o;
  output reg vset_vill_o;
  output reg [NK_VL_W-1:0] vset_vl_o;

  wire [4:0] f_vd = insn_i[11:7];
  wire [4:0] f_vs1 = insn_i[19:15];
  wire [63:0] uimm5 = {59'd0, f_vs1};

  wire unused_insn = ^{insn_i[14:12], insn_i[6:0]};

  // LMUL as a signed log2, -3 to 3
  wire signed [3:0] lmul_log = {vtype_lmul_i[2], vtype_lmul_i};

  reg [10:0] new_vtype_raw;
  reg [63:0] avl;
  reg avl_keep;
  reg avl_max;
  reg new_vill;
  reg signed [3:0] new_lmul_log;
  reg [3:0] vlmax_log;
  reg [NK_VL_W:0] vlmax;
  reg signed [4:0] old_ratio;
  reg signed [4:0] new_ratio;

  always @(*) begin
    if (insn_i[31] == 1'b0) begin
      new_vtype_raw = insn_i[30:20];
    end else if (insn_i[30] == 1'b1) begin
      new_vtype_raw = {1'b0, insn_i[29:20]};
    end else begin
      new_vtype_raw = rs2_i[10:0];
    end
    avl = (insn_i[31:30] == 2'b11) ? uimm5 : rs1_i;
    avl_max = (insn_i[31:30] != 2'b11) && (f_vs1 == 5'd0) && (f_vd != 5'd0);
    avl_keep = (insn_i[31:30] != 2'b11) && (f_vs1 == 5'd0) && (f_vd == 5'd0);

    new_lmul_log = {new_vtype_raw[2], new_vtype_raw[2:0]};
    new_vill     = (new_vtype_raw[5] == 1'b1) || (new_vtype_raw[10:8] != 3'd0)
                || (new_vtype_raw[2] == 1'b1)
                || ((insn_i[31:30] == 2'b10) && (rs2_i[63:11] != 53'd0))
;
    vlmax_log = 4'd6 - {2'b00, new_vtype_raw[4:3]} + new_lmul_log;
    vlmax = {{NK_VL_W{1'b0}}, 1'b1} << vlmax_log;
    old_ratio = $signed({3'b000, vtype_sew_i}) - {lmul_log[3], lmul_log};
    new_ratio = $signed({3'b000, new_vtype_raw[4:3]}) - {new_lmul_log[3], new_lmul_log};

    // keeping vl under a new SEW/LMUL ratio is reserved, and sets vill
    if (avl_keep && (vill_i || (old_ratio != new_ratio))) begin
      new_vill = 1'b1;
    end

    vset_vill_o  = new_vill;
    vset_vtype_o = new_vill ? 8'd0 : new_vtype_raw[7:0];
    if (new_vill) begin
      vset_vl_o = {NK_VL_W{1'b0}};
    end else if (avl_keep) begin
      vset_vl_o = vl_i;
    end else if (avl_max || (avl >= {53'd0, vlmax})) begin
      vset_vl_o = vlmax[NK_VL_W-1:0];
    end else begin
      vset_vl_o = avl[NK_VL_W-1:0];
    end
  end

endmodule
