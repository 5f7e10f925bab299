// ============================================================================
// nk_vseq_vset.v : vsetvl, vsetvli and vsetivli
// ============================================================================

module nk_vseq_vset (
    insn_i,
    rs1_i,
    rs2_i,
    vl_i,
    vset_vtype_o,
    vset_vill_o,
    vset_vl_o
);

  `include "nk_vec.vh"

  input wire [31:0] insn_i;
  input wire [63:0] rs1_i;
  input wire [63:0] rs2_i;
  input wire [NK_VL_W-1:0] vl_i;
  output reg [7:0] vset_vtype_o;
  output reg vset_vill_o;
  output reg [NK_VL_W-1:0] vset_vl_o;

  wire [4:0] f_vd = insn_i[11:7];
  wire [4:0] f_vs1 = insn_i[19:15];
  wire [63:0] uimm5 = {59'd0, f_vs1};

  wire unused_insn = ^{insn_i[14:12], insn_i[6:0]};

  reg [10:0] new_vtype_raw;
  reg [63:0] avl;
  reg avl_keep;
  reg avl_max;
  reg new_vill;
  reg signed [3:0] new_lmul_log;
  reg [3:0] vlmax_log;
  reg [NK_VL_W-1:0] vlmax;
  reg avl_over;
  reg vl_over;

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
    vlmax = {{(NK_VL_W - 1) {1'b0}}, 1'b1} << vlmax_log;

    // AVL reaches VLMAX = 2^k when any of its bits from k up is set, which
    // is shallower than a 64-bit comparison on the dispatch path.
    avl_over = (avl[63:NK_VL_W] != {(64 - NK_VL_W) {1'b0}})
            || ((avl[NK_VL_W-1:0] & ({NK_VL_W{1'b1}} << vlmax_log)) != {NK_VL_W{1'b0}});

    // Keeping vl under a new SEW/LMUL ratio is reserved. Here vl is kept up
    // to the new VLMAX and vill stays clear.
    vl_over = (vl_i & ({NK_VL_W{1'b1}} << vlmax_log)) != {NK_VL_W{1'b0}};

    vset_vill_o  = new_vill;
    vset_vtype_o = new_vill ? 8'd0 : new_vtype_raw[7:0];
    if (new_vill) begin
      vset_vl_o = {NK_VL_W{1'b0}};
    end else if (avl_keep) begin
      vset_vl_o = vl_over ? vlmax : vl_i;
    end else if (avl_max || avl_over) begin
      vset_vl_o = vlmax;
    end else begin
      vset_vl_o = avl[NK_VL_W-1:0];
    end
  end

endmodule
