// ============================================================================
// nk_lane_mac.v : multiply-accumulate unit with four 16x16 multipliers
// ============================================================================

module nk_lane_mac (
    clk_i,
    rst_ni,
    fire_i,
    uop_i,
    a_i,
    b_i,
    c_i,
    d_i,
    lane_idx_i,
    v0_i,
    busy_o,
    inflight_o,
    wq_push_o,
    wq_we_o,
    wq_addr_o,
    wq_data_o,
    wq_tag_o,
    wq_sat_o,
    idle_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lane_fn.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire fire_i;
  input wire [NK_LN_UOP_W-1:0] uop_i;
  input wire [NK_LANE_W-1:0] a_i;
  input wire [NK_LANE_W-1:0] b_i;
  input wire [NK_LANE_W-1:0] c_i;
  input wire [NK_LANE_W-1:0] d_i;
  input wire [1:0] lane_idx_i;
  input wire [NK_LN_MASK_BITS-1:0] v0_i;
  output wire busy_o;
  output wire [2:0] inflight_o;
  output reg wq_push_o;
  output reg [1:0] wq_we_o;
  output reg [2*NK_VRF_ADDR_W-1:0] wq_addr_o;
  output reg [2*NK_LANE_W-1:0] wq_data_o;
  output reg [NK_LN_TAG_W-1:0] wq_tag_o;
  output reg wq_sat_o;
  output wire idle_o;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // ==========================================================================
  // Issue: decode, enables and operand hold
  // ==========================================================================

  wire [NK_LN_OP_W-1:0] op = uop_i[NK_LN_U_OP+:NK_LN_OP_W];
  wire [  NK_SEW_W-1:0] sew = uop_i[NK_LN_U_SEW+:NK_SEW_W];
  wire                  op_madd = (op == NK_MAC_MADD) || (op == NK_MAC_NMSUB);

  wire [          63:0] en_issue;
  wire [           7:0] unused_window;
  wire                  unused_full;

  nk_lane_en u_en (
      .uop_i      (uop_i),
      .lane_idx_i (lane_idx_i),
      .v0_i       (v0_i),
      .v0_data_i  (1'b0),
      .count_i    (7'd0),
      .en_o       (en_issue),
      .full_o     (unused_full),
      .v0_window_o(unused_window)
  );

  reg [2:0] passes;

  always @* begin
    case (sew)
      NK_SEW_8:  passes = 3'd2;
      NK_SEW_16: passes = 3'd1;
      NK_SEW_32: passes = 3'd2;
      default:   passes = 3'd4;
    endcase
  end

  reg hold_valid_q;
  reg [2:0] hold_pass_q;
  reg [2:0] hold_passes_q;
  reg [NK_LN_OP_W-1:0] hold_op_q;
  reg [NK_SEW_W-1:0] hold_sew_q;
  reg [NK_VXRM_W-1:0] hold_vxrm_q;
  reg [NK_LN_TAG_W-1:0] hold_tag_q;
  reg [NK_VRF_ADDR_W-1:0] hold_vd_q;
  reg [63:0] hold_m1_q;
  reg [63:0] hold_m2_q;
  reg [63:0] hold_b_q;
  reg [63:0] hold_c_q;
  reg [63:0] hold_d_q;
  reg [7:0] hold_en_q;

  // ---------------------------------------------------------------- current pass
  // The first pass multiplies straight from the operand queues, and later
  // passes of a multi-pass word from the held copy.
  wire [2:0] cur_pass = fire_i ? 3'd0 : hold_pass_q;
  wire [2:0] cur_passes = fire_i ? passes : hold_passes_q;
  wire cur_last = (cur_pass == cur_passes - 3'd1);
  wire [NK_LN_OP_W-1:0] cur_op = fire_i ? op : hold_op_q;
  wire [NK_SEW_W-1:0] cur_sew = fire_i ? sew : hold_sew_q;
  wire [NK_VXRM_W-1:0] cur_vxrm = fire_i ? uop_i[NK_LN_U_VXRM+:NK_VXRM_W] : hold_vxrm_q;
  wire [NK_LN_TAG_W-1:0] cur_tag = fire_i ? uop_i[NK_LN_U_TAG+:NK_LN_TAG_W] : hold_tag_q;
  wire [NK_VRF_ADDR_W-1:0] cur_vd = fire_i ? uop_i[NK_LN_U_VD+:NK_VRF_ADDR_W] : hold_vd_q;
  wire [63:0] cur_m1 = !fire_i ? hold_m1_q : uop_i[NK_LN_U_ASCALAR] ? replicate(
      uop_i[NK_LN_U_SCALAR+:64], sew
  ) : a_i;
  wire [63:0] cur_m2 = !fire_i ? hold_m2_q : op_madd ? c_i : b_i;
  wire [63:0] cur_b = fire_i ? b_i : hold_b_q;
  wire [63:0] cur_c = fire_i ? c_i : hold_c_q;
  wire [63:0] cur_d = fire_i ? d_i : hold_d_q;
  wire [7:0] cur_en = fire_i ? en_issue[7:0] : hold_en_q;
  wire m_enter = fire_i || hold_valid_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q  <= 1'b0;
      hold_pass_q   <= 3'd0;
      hold_passes_q <= 3'd1;
      hold_op_q     <= {NK_LN_OP_W{1'b0}};
      hold_sew_q    <= NK_SEW_8;
    end else if (m_enter) begin
      hold_valid_q  <= !cur_last;
      hold_pass_q   <= cur_pass + 3'd1;
      hold_passes_q <= cur_passes;
      hold_op_q     <= cur_op;
      hold_sew_q    <= cur_sew;
    end
  end

  always @(posedge clk_i) begin
    if (fire_i) begin
      hold_vxrm_q <= cur_vxrm;
      hold_tag_q  <= cur_tag;
      hold_vd_q   <= cur_vd;
      hold_m1_q   <= cur_m1;
      hold_m2_q   <= cur_m2;
      hold_b_q    <= b_i;
      hold_c_q    <= c_i;
      hold_d_q    <= d_i;
      hold_en_q   <= en_issue[7:0];
    end
  end

  // ==========================================================================
  // M: four 17x17 multiplies per pass
  // ==========================================================================

  wire m1_signed = !((cur_op == NK_MAC_MULHU) || (cur_op == NK_MAC_MULHSU) ||
      (cur_op == NK_MAC_WMULU) || (cur_op == NK_MAC_WMULSU) ||
      (cur_op == NK_MAC_WMACCU) || (cur_op == NK_MAC_WMACCUS));
  wire m2_signed = !((cur_op == NK_MAC_MULHU) || (cur_op == NK_MAC_WMULU) ||
      (cur_op == NK_MAC_WMACCU) || (cur_op == NK_MAC_WMACCSU));

  reg [16:0] mul_x[0:3];
  reg [16:0] mul_y[0:3];
  wire [33:0] mul_p[0:3];
  integer k;

  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      case (cur_sew)
        NK_SEW_8: begin
          mul_x[k] = {{9{m1_signed & cur_m1[32*cur_pass[0]+8*k+7]}}, cur_m1[32*cur_pass[0]+8*k+:8]};
          mul_y[k] = {{9{m2_signed & cur_m2[32*cur_pass[0]+8*k+7]}}, cur_m2[32*cur_pass[0]+8*k+:8]};
        end
        NK_SEW_16: begin
          mul_x[k] = {m1_signed & cur_m1[16*k+15], cur_m1[16*k+:16]};
          mul_y[k] = {m2_signed & cur_m2[16*k+15], cur_m2[16*k+:16]};
        end
        NK_SEW_32: begin
          // Partial k multiplies half k[1] of one operand by half k[0] of the other.
          mul_x[k] = {
            m1_signed & k[1] & cur_m1[32*cur_pass[0]+31], cur_m1[32*cur_pass[0]+16*k[1]+:16]
          };
          mul_y[k] = {
            m2_signed & k[0] & cur_m2[32*cur_pass[0]+31], cur_m2[32*cur_pass[0]+16*k[0]+:16]
          };
        end
        default: begin
          // Pass p forms row p: chunk p of the first operand by every chunk of the second.
          mul_x[k] = {
            m1_signed & (cur_pass[1:0] == 2'd3) & cur_m1[63], cur_m1[16*cur_pass[1:0]+:16]
          };
          mul_y[k] = {m2_signed & (k == 3) & cur_m2[63], cur_m2[16*k+:16]};
        end
      endcase
    end
  end

  genvar mul;
  generate
    for (mul = 0; mul < 4; mul = mul + 1) begin : g_mul
      assign mul_p[mul] = $signed(mul_x[mul]) * $signed(mul_y[mul]);
    end
  endgenerate

  // ---------------------------------------------------------------- M registers
  reg                     m_valid_q;
  reg                     m_last_q;
  reg [              1:0] m_pass_q;
  reg [   NK_LN_OP_W-1:0] m_op_q;
  reg [     NK_SEW_W-1:0] m_sew_q;
  reg [    NK_VXRM_W-1:0] m_vxrm_q;
  reg [  NK_LN_TAG_W-1:0] m_tag_q;
  reg [NK_VRF_ADDR_W-1:0] m_vd_q;
  reg [             33:0] m_p_q     [0:3];
  reg [             63:0] m_b_q;
  reg [             63:0] m_c_q;
  reg [             63:0] m_d_q;
  reg [              7:0] m_en_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      m_last_q  <= 1'b0;
      m_pass_q  <= 2'd0;
      m_op_q    <= {NK_LN_OP_W{1'b0}};
      m_sew_q   <= NK_SEW_8;
    end else begin
      m_valid_q <= m_enter;
      if (m_enter) begin
        m_last_q <= cur_last;
        m_pass_q <= cur_pass[1:0];
        m_op_q   <= cur_op;
        m_sew_q  <= cur_sew;
      end
    end
  end

  always @(posedge clk_i) begin
    if (m_enter) begin
      m_vxrm_q <= cur_vxrm;
      m_tag_q  <= cur_tag;
      m_vd_q   <= cur_vd;
      for (k = 0; k < 4; k = k + 1) begin
        m_p_q[k] <= mul_p[k];
      end
      m_b_q  <= cur_b;
      m_c_q  <= cur_c;
      m_d_q  <= cur_d;
      m_en_q <= cur_en;
    end
  end

  // ==========================================================================
  // A: product assembly
  // ==========================================================================

  wire signed [63:0] part0 = {{30{m_p_q[0][33]}}, m_p_q[0]};
  wire signed [63:0] part1 = {{30{m_p_q[1][33]}}, m_p_q[1]};
  wire signed [63:0] part2 = {{30{m_p_q[2][33]}}, m_p_q[2]};
  wire signed [63:0] part3 = {{30{m_p_q[3][33]}}, m_p_q[3]};
  wire [63:0] prod32 = part0 + (part1 <<< 16) + (part2 <<< 16) + (part3 <<< 32);

  // A 64-bit product accumulates one row per pass, shifted right by 16 bits
  // so that the low 16 bits of the running sum are final and retire.
  reg signed [81:0] row_acc_q;
  reg [31:0] row_low_q;
  wire signed [81:0] row_prev = (m_pass_q == 2'd0) ? 82'sd0 : (row_acc_q >>> 16);
  wire signed [81:0] row_sum = row_prev + {{48{m_p_q[0][33]}}, m_p_q[0]} +
      ({{48{m_p_q[1][33]}}, m_p_q[1]} <<< 16) + ({{48{m_p_q[2][33]}}, m_p_q[2]} <<< 32) +
      ({{48{m_p_q[3][33]}}, m_p_q[3]} <<< 48);

  always @(posedge clk_i) begin
    if (m_valid_q && (m_sew_q == NK_SEW_64)) begin
      row_acc_q <= row_sum;
      case (m_pass_q)
        2'd1:    row_low_q[15:0] <= row_acc_q[15:0];
        2'd2:    row_low_q[31:16] <= row_acc_q[15:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------- A registers
  reg                     a_valid_q;
  reg                     a_last_q;
  reg [              1:0] a_pass_q;
  reg [   NK_LN_OP_W-1:0] a_op_q;
  reg [     NK_SEW_W-1:0] a_sew_q;
  reg [    NK_VXRM_W-1:0] a_vxrm_q;
  reg [  NK_LN_TAG_W-1:0] a_tag_q;
  reg [NK_VRF_ADDR_W-1:0] a_vd_q;
  reg [            127:0] a_prod_q;
  reg [             63:0] a_b_q;
  reg [             63:0] a_c_q;
  reg [             63:0] a_d_q;
  reg [              7:0] a_en_q;

  reg [            127:0] prod_a;

  always @* begin
    case (m_sew_q)
      NK_SEW_8: begin
        prod_a = 128'd0;
        for (k = 0; k < 4; k = k + 1) begin
          prod_a[16*k+:16] = m_p_q[k][15:0];
        end
      end
      NK_SEW_16: begin
        prod_a = 128'd0;
        for (k = 0; k < 4; k = k + 1) begin
          prod_a[32*k+:32] = m_p_q[k][31:0];
        end
      end
      NK_SEW_32: prod_a = {64'd0, prod32};
      default:   prod_a = {row_sum[79:0], row_acc_q[15:0], row_low_q[31:0]};
    endcase
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_last_q  <= 1'b0;
      a_pass_q  <= 2'd0;
      a_op_q    <= {NK_LN_OP_W{1'b0}};
      a_sew_q   <= NK_SEW_8;
    end else begin
      a_valid_q <= m_valid_q;
      if (m_valid_q) begin
        a_last_q <= m_last_q;
        a_pass_q <= m_pass_q;
        a_op_q   <= m_op_q;
        a_sew_q  <= m_sew_q;
      end
    end
  end

  always @(posedge clk_i) begin
    if (m_valid_q) begin
      a_vxrm_q <= m_vxrm_q;
      a_tag_q  <= m_tag_q;
      a_vd_q   <= m_vd_q;
      a_prod_q <= prod_a;
      a_b_q    <= m_b_q;
      a_c_q    <= m_c_q;
      a_d_q    <= m_d_q;
      a_en_q   <= m_en_q;
    end
  end

  // ==========================================================================
  // R: accumulate, round and saturate
  // ==========================================================================

  wire a_wide = (a_op_q >= NK_MAC_WMULU) && (a_op_q <= NK_MAC_WMACCUS);
  wire a_high = (a_op_q == NK_MAC_MULH) || (a_op_q == NK_MAC_MULHU) || (a_op_q == NK_MAC_MULHSU);
  wire a_neg = (a_op_q == NK_MAC_NMSAC) || (a_op_q == NK_MAC_NMSUB);
  wire a_smul = (a_op_q == NK_MAC_SMUL);
  wire a_acc = (a_op_q >= NK_MAC_MACC) && (a_op_q <= NK_MAC_NMSUB) ||
      (a_op_q >= NK_MAC_WMACCU) && (a_op_q <= NK_MAC_WMACCUS);
  wire a_madd = (a_op_q == NK_MAC_MADD) || (a_op_q == NK_MAC_NMSUB);
  wire [63:0] addend_word = a_madd ? a_b_q : a_c_q;

  // Result of this pass within the two destination words.
  reg [127:0] res_r;
  reg [127:0] res_keep_r;
  reg [7:0] sat_r;
  reg [15:0] p16;
  reg [31:0] p32;
  reg [63:0] p64;
  reg [63:0] wide_add;
  reg [16:0] s8;
  reg [32:0] s16;
  reg [64:0] s32;
  reg [64:0] s64;
  reg [31:0] add32;
  reg [7:0] add8;
  reg [15:0] add16;
  reg [63:0] add64;
  reg [3:0] elem;

  always @* begin
    res_r      = 128'd0;
    res_keep_r = 128'd0;
    sat_r      = 8'd0;
    p16        = 16'd0;
    p32        = 32'd0;
    p64        = 64'd0;
    wide_add   = 64'd0;
    s8         = 17'd0;
    s16        = 33'd0;
    s32        = 65'd0;
    s64        = 65'd0;
    add8       = 8'd0;
    add16      = 16'd0;
    add32      = 32'd0;
    add64      = 64'd0;
    elem       = 4'd0;
    case (a_sew_q)
      NK_SEW_8: begin
        for (k = 0; k < 4; k = k + 1) begin
          elem = {1'b0, a_pass_q[0], k[1:0]};
          p16  = a_prod_q[16*k+:16];
          if (a_wide) begin
            wide_add = a_pass_q[0] ? a_d_q : a_c_q;
            add16 = a_acc ? wide_add[16*k+:16] : 16'd0;
            res_r[64*a_pass_q[0]+16*k+:16] = add16 + p16;
            res_keep_r[64*a_pass_q[0]+16*k+:16] = {16{a_en_q[elem[2:0]]}};
          end else begin
            add8 = addend_word[8*elem+:8];
            if (a_smul) begin
              s8 = ({{8{p16[15]}}, p16[15:7]}) +
                  {16'd0, round_inc(a_vxrm_q, p16[7], p16[6], |p16[5:0])};
              if (s8[8] != s8[7]) begin
                sat_r[elem[2:0]] = 1'b1;
                res_r[8*elem+:8] = s8[8] ? 8'h80 : 8'h7f;
              end else begin
                res_r[8*elem+:8] = s8[7:0];
              end
            end else if (a_high) begin
              res_r[8*elem+:8] = p16[15:8];
            end else if (a_acc) begin
              res_r[8*elem+:8] = a_neg ? add8 - p16[7:0] : add8 + p16[7:0];
            end else begin
              res_r[8*elem+:8] = p16[7:0];
            end
            res_keep_r[8*elem+:8] = {8{a_en_q[elem[2:0]]}};
          end
        end
      end
      NK_SEW_16: begin
        for (k = 0; k < 4; k = k + 1) begin
          p32 = a_prod_q[32*k+:32];
          if (a_wide) begin
            wide_add = k[1] ? a_d_q : a_c_q;
            add32 = a_acc ? wide_add[32*k[0]+:32] : 32'd0;
            res_r[32*k+:32] = add32 + p32;
            res_keep_r[32*k+:32] = {32{a_en_q[k]}};
          end else begin
            add16 = addend_word[16*k+:16];
            if (a_smul) begin
              s16 = {{16{p32[31]}}, p32[31:15]} +
                  {32'd0, round_inc(a_vxrm_q, p32[15], p32[14], |p32[13:0])};
              if (s16[16] != s16[15]) begin
                sat_r[k] = 1'b1;
                res_r[16*k+:16] = s16[16] ? 16'h8000 : 16'h7fff;
              end else begin
                res_r[16*k+:16] = s16[15:0];
              end
            end else if (a_high) begin
              res_r[16*k+:16] = p32[31:16];
            end else if (a_acc) begin
              res_r[16*k+:16] = a_neg ? add16 - p32[15:0] : add16 + p32[15:0];
            end else begin
              res_r[16*k+:16] = p32[15:0];
            end
            res_keep_r[16*k+:16] = {16{a_en_q[k]}};
          end
        end
      end
      NK_SEW_32: begin
        p64 = a_prod_q[63:0];
        if (a_wide) begin
          wide_add = a_pass_q[0] ? a_d_q : a_c_q;
          add64 = a_acc ? wide_add : 64'd0;
          res_r[64*a_pass_q[0]+:64] = add64 + p64;
          res_keep_r[64*a_pass_q[0]+:64] = {64{a_en_q[{2'd0, a_pass_q[0]}]}};
        end else begin
          add32 = addend_word[32*a_pass_q[0]+:32];
          if (a_smul) begin
            s32 = {{32{p64[63]}}, p64[63:31]} +
                {64'd0, round_inc(a_vxrm_q, p64[31], p64[30], |p64[29:0])};
            if (s32[32] != s32[31]) begin
              sat_r[{2'd0, a_pass_q[0]}] = 1'b1;
              res_r[32*a_pass_q[0]+:32]  = s32[32] ? 32'h8000_0000 : 32'h7fff_ffff;
            end else begin
              res_r[32*a_pass_q[0]+:32] = s32[31:0];
            end
          end else if (a_high) begin
            res_r[32*a_pass_q[0]+:32] = p64[63:32];
          end else if (a_acc) begin
            res_r[32*a_pass_q[0]+:32] = a_neg ? add32 - p64[31:0] : add32 + p64[31:0];
          end else begin
            res_r[32*a_pass_q[0]+:32] = p64[31:0];
          end
          res_keep_r[32*a_pass_q[0]+:32] = {32{a_en_q[{2'd0, a_pass_q[0]}]}};
        end
      end
      default: begin
        // Only the last of the four passes holds the whole product.
        add64 = addend_word;
        if (!a_last_q) begin
          res_r = 128'd0;
        end else if (a_smul) begin
          s64 = a_prod_q[127:63] +
              {64'd0, round_inc(a_vxrm_q, a_prod_q[63], a_prod_q[62], |a_prod_q[61:0])};
          if (s64[64] != s64[63]) begin
            sat_r[0] = 1'b1;
            res_r[63:0] = s64[64] ? 64'h8000_0000_0000_0000 : 64'h7fff_ffff_ffff_ffff;
          end else begin
            res_r[63:0] = s64[63:0];
          end
        end else if (a_high) begin
          res_r[63:0] = a_prod_q[127:64];
        end else if (a_acc) begin
          res_r[63:0] = a_neg ? add64 - a_prod_q[63:0] : add64 + a_prod_q[63:0];
        end else begin
          res_r[63:0] = a_prod_q[63:0];
        end
        res_keep_r[63:0] = {64{a_en_q[0] && a_last_q}};
      end
    endcase
  end

  // ---------------------------------------------------------------- result assembly over passes
  reg  [127:0] asm_data_q;
  reg  [127:0] asm_keep_q;
  reg          asm_sat_q;
  wire [127:0] asm_data = (a_pass_q == 2'd0) ? res_r : (asm_data_q | res_r);
  wire [127:0] asm_keep = (a_pass_q == 2'd0) ? res_keep_r : (asm_keep_q | res_keep_r);
  wire         asm_sat = ((a_pass_q != 2'd0) && asm_sat_q) || (|sat_r);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_sat_q <= 1'b0;
    end else if (a_valid_q) begin
      asm_sat_q <= asm_sat;
    end
  end

  always @(posedge clk_i) begin
    if (a_valid_q) begin
      asm_data_q <= asm_data;
      asm_keep_q <= asm_keep;
    end
  end

  // ---------------------------------------------------------------- write queue push
  wire [127:0] old_pair = {a_d_q, a_c_q};

  always @* begin
    wq_push_o = a_valid_q && a_last_q;
    wq_we_o   = a_wide ? 2'b11 : 2'b01;
    wq_addr_o = {a_vd_q | {{(NK_VRF_ADDR_W - 1) {1'b0}}, 1'b1}, a_vd_q};
    wq_data_o = (asm_data & asm_keep) | (old_pair & ~asm_keep);
    wq_tag_o  = a_tag_q;
    wq_sat_o  = asm_sat;
  end

  // ---------------------------------------------------------------- status
  assign busy_o = hold_valid_q;
  assign inflight_o = {2'd0, hold_valid_q} + {2'd0, m_valid_q && m_last_q} +
      {2'd0, a_valid_q && a_last_q};
  assign idle_o = !hold_valid_q && !m_valid_q && !a_valid_q;

  wire unused_bits = ^{unused_window, en_issue[63:8], s8[16:9], s16[32:17], s32[64:33],
      row_sum[81:80]};

endmodule
