// ============================================================================
// nk_lane_mac.v : multiply-accumulate unit with four 16x16 multipliers
// ============================================================================

module nk_lane_mac (
    clk_i,
    rst_ni,
    go_i,
    op_i,
    sew_i,
    vxrm_i,
    vd_i,
    en_i,
    a_i,
    b_i,
    c_i,
    d_i,
    busy_o,
    pop_o,
    inflight_o,
    wq_push_o,
    wq_we_o,
    wq_vd_o,
    wq_data_o,
    wq_sat_o,
    idle_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"
  `include "nk_lane_fn.vh"

  input wire clk_i;
  input wire rst_ni;
  input wire go_i;
  input wire [NK_LN_OP_W-1:0] op_i;
  input wire [NK_SEW_W-1:0] sew_i;
  input wire [NK_VXRM_W-1:0] vxrm_i;
  input wire [NK_VRF_ADDR_W-1:0] vd_i;
  input wire [7:0] en_i;
  input wire [NK_LANE_W-1:0] a_i;
  input wire [NK_LANE_W-1:0] b_i;
  input wire [NK_LANE_W-1:0] c_i;
  input wire [NK_LANE_W-1:0] d_i;
  output wire busy_o;
  output wire pop_o;
  output wire [1:0] inflight_o;
  output wire wq_push_o;
  output wire [1:0] wq_we_o;
  output wire [NK_VRF_ADDR_W-1:0] wq_vd_o;
  output wire [2*NK_LANE_W-1:0] wq_data_o;
  output wire wq_sat_o;
  output wire idle_o;

  // Part of the product that a result takes.
  localparam [1:0] KIND_LOW = 2'd0;
  localparam [1:0] KIND_HIGH = 2'd1;
  localparam [1:0] KIND_SMUL = 2'd2;

  integer k;

  // ==========================================================================
  // M: four 17x17 multiplies per pass
  // ==========================================================================

  // A multi-pass word stays at the head of the operand queues until its last
  // pass, so every pass reads its operands straight from the queue heads.
  reg [1:0] pass_q;
  reg [1:0] last_pass;

  always @* begin
    case (sew_i)
      NK_SEW_8:  last_pass = 2'd1;
      NK_SEW_16: last_pass = 2'd0;
      NK_SEW_32: last_pass = 2'd1;
      default:   last_pass = 2'd3;
    endcase
  end

  wire last = (pass_q == last_pass);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= 2'd0;
    end else if (go_i) begin
      pass_q <= last ? 2'd0 : pass_q + 2'd1;
    end
  end

  assign busy_o = (pass_q != 2'd0);
  assign pop_o  = go_i && last;

  wire op_madd = (op_i == NK_MAC_MADD) || (op_i == NK_MAC_NMSUB);
  wire op_wide = (op_i >= NK_MAC_WMULU) && (op_i <= NK_MAC_WMACCUS);
  wire m1_signed = !((op_i == NK_MAC_MULHU) || (op_i == NK_MAC_MULHSU) ||
      (op_i == NK_MAC_WMULU) || (op_i == NK_MAC_WMULSU) ||
      (op_i == NK_MAC_WMACCU) || (op_i == NK_MAC_WMACCUS));
  wire m2_signed = !((op_i == NK_MAC_MULHU) || (op_i == NK_MAC_WMULU) ||
      (op_i == NK_MAC_WMACCU) || (op_i == NK_MAC_WMACCSU));
  wire [63:0] m1 = a_i;
  wire [63:0] m2 = op_madd ? c_i : b_i;

  reg [16:0] mul_x[0:3];
  reg [16:0] mul_y[0:3];
  reg [1:0] half_x;
  reg [1:0] half_y;
  reg [15:0] x16;
  reg [15:0] y16;
  wire [33:0] mul_p[0:3];

  // Every multiplier input is one halfword of its operand, or one byte of it
  // at SEW 8, with the sign bit of the operand's top chunk.
  always @* begin
    for (k = 0; k < 4; k = k + 1) begin
      case (sew_i)
        NK_SEW_8: begin
          half_x = {pass_q[0], k[1]};
          half_y = {pass_q[0], k[1]};
        end
        NK_SEW_16: begin
          half_x = k[1:0];
          half_y = k[1:0];
        end
        NK_SEW_32: begin
          half_x = {pass_q[0], k[1]};
          half_y = {pass_q[0], k[0]};
        end
        default: begin
          half_x = pass_q;
          half_y = k[1:0];
        end
      endcase
      x16 = m1[16*half_x+:16];
      y16 = m2[16*half_y+:16];
      case (sew_i)
        NK_SEW_8: begin
          mul_x[k] = k[0] ? {{9{m1_signed & x16[15]}}, x16[15:8]} :
              {{9{m1_signed & x16[7]}}, x16[7:0]};
          mul_y[k] = k[0] ? {{9{m2_signed & y16[15]}}, y16[15:8]} :
              {{9{m2_signed & y16[7]}}, y16[7:0]};
        end
        NK_SEW_16: begin
          mul_x[k] = {m1_signed & x16[15], x16};
          mul_y[k] = {m2_signed & y16[15], y16};
        end
        NK_SEW_32: begin
          // Partial k multiplies half k[1] of one operand by half k[0] of the other.
          mul_x[k] = {m1_signed & k[1] & x16[15], x16};
          mul_y[k] = {m2_signed & k[0] & y16[15], y16};
        end
        default: begin
          // Pass p forms row p: chunk p of the first operand by every chunk
          // of the second. Only the low half of the product is kept, and it
          // does not depend on the signs.
          mul_x[k] = {1'b0, x16};
          mul_y[k] = {1'b0, y16};
        end
      endcase
    end
  end

  genvar mul;
  generate
    for (mul = 0; mul < 4; mul = mul + 1) begin : g_mul
      nk_lane_mul u_mul (
          .x_i      (mul_x[mul]),
          .y_i      (mul_y[mul]),
          .product_o(mul_p[mul])
      );
    end
  endgenerate

  // ---------------------------------------------------------------- addend and old destination
  // The low word is the addend of a single-width operation and the high word
  // the old destination; a widening operation uses both words for both.
  wire [127:0] pair = {op_wide ? d_i : c_i, (op_wide || !op_madd) ? c_i : b_i};

  reg  [  1:0] kind;

  always @* begin
    case (op_i)
      NK_MAC_MULH, NK_MAC_MULHU, NK_MAC_MULHSU: kind = KIND_HIGH;
      NK_MAC_SMUL:                              kind = KIND_SMUL;
      default:                                  kind = KIND_LOW;
    endcase
  end

  // ---------------------------------------------------------------- M registers
  reg                     m_valid_q;
  reg                     m_last_q;
  reg [              1:0] m_pass_q;
  reg [     NK_SEW_W-1:0] m_sew_q;
  reg                     m_wide_q;
  reg                     m_acc_q;
  reg                     m_neg_q;
  reg [              1:0] m_kind_q;
  reg [    NK_VXRM_W-1:0] m_vxrm_q;
  reg [NK_VRF_ADDR_W-1:0] m_vd_q;
  reg [              7:0] m_en_q;
  reg [            127:0] m_pair_q;
  reg [             33:0] m_product_q[0:3];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      m_last_q  <= 1'b0;
      m_pass_q  <= 2'd0;
      m_sew_q   <= NK_SEW_8;
    end else begin
      m_valid_q <= go_i;
      if (go_i) begin
        m_last_q <= last;
        m_pass_q <= pass_q;
        m_sew_q  <= sew_i;
      end
    end
  end

  // Data registers of each stage sit behind one clock gate, loaded only when
  // the stage takes a pass.
  wire clk_m;
  wire clk_a;
  wire clk_r;
  wire clk_row;
  wire clk_low0;
  wire clk_low1;

  nk_clk_gate u_m_gate (
      .clk_i(clk_i),
      .en_i (go_i),
      .clk_o(clk_m)
  );

  always @(posedge clk_m) begin
    m_wide_q <= op_wide;
    m_acc_q  <= (op_i >= NK_MAC_MACC) && (op_i <= NK_MAC_NMSUB) ||
        (op_i >= NK_MAC_WMACCU) && (op_i <= NK_MAC_WMACCUS);
    m_neg_q <= (op_i == NK_MAC_NMSAC) || (op_i == NK_MAC_NMSUB);
    m_kind_q <= kind;
    m_vxrm_q <= vxrm_i;
    m_vd_q <= vd_i;
    m_en_q <= en_i;
    m_pair_q <= pair;
    for (k = 0; k < 4; k = k + 1) begin
      m_product_q[k] <= mul_p[k];
    end
  end

  // ==========================================================================
  // A: product assembly
  // ==========================================================================

  // One five-input sum serves both multi-pass widths. At SEW 32 it adds the
  // four partials of one 32x32 product. At SEW 64 it adds row p to the
  // running sum shifted right by 16 bits, so the low 16 bits of the running
  // sum are final after each pass and retire. Zve64x issues no multiply
  // that reads the high half of a 64-bit product (vmulh, vmulhu, vmulhsu
  // and vsmul at SEW 64 are illegal), so the sum keeps only the bits that
  // reach the low half.
  wire m_sew64 = (m_sew_q == NK_SEW_64);
  reg [63:0] row_sum_q;
  reg [15:0] row_low0_q;
  reg [15:0] row_low1_q;

  wire [63:0] part0 = {{30{m_product_q[0][33]}}, m_product_q[0]};
  wire [63:0] part1 = {{30{m_product_q[1][33]}}, m_product_q[1]};
  wire [63:0] part2 = {{30{m_product_q[2][33]}}, m_product_q[2]};
  wire [63:0] part3 = {{30{m_product_q[3][33]}}, m_product_q[3]};
  wire [63:0] carried = (m_sew64 && (m_pass_q != 2'd0)) ? {16'd0, row_sum_q[63:16]} : 64'd0;
  wire [63:0] sum_a = carried + part0 + (part1 << 16) + (m_sew64 ? (part2 << 32) : (part2 << 16)) +
      (m_sew64 ? (part3 << 48) : (part3 << 32));

  nk_clk_gate u_row_gate (
      .clk_i(clk_i),
      .en_i (m_valid_q && m_sew64),
      .clk_o(clk_row)
  );

  nk_clk_gate u_low0_gate (
      .clk_i(clk_i),
      .en_i (m_valid_q && m_sew64 && (m_pass_q == 2'd1)),
      .clk_o(clk_low0)
  );

  nk_clk_gate u_low1_gate (
      .clk_i(clk_i),
      .en_i (m_valid_q && m_sew64 && (m_pass_q == 2'd2)),
      .clk_o(clk_low1)
  );

  always @(posedge clk_row) begin
    row_sum_q <= sum_a;
  end

  always @(posedge clk_low0) begin
    row_low0_q <= row_sum_q[15:0];
  end

  always @(posedge clk_low1) begin
    row_low1_q <= row_sum_q[15:0];
  end

  reg [127:0] product_a;

  always @* begin
    product_a = 128'd0;
    case (m_sew_q)
      NK_SEW_8: begin
        for (k = 0; k < 4; k = k + 1) begin
          product_a[16*k+:16] = m_product_q[k][15:0];
        end
      end
      NK_SEW_16: begin
        for (k = 0; k < 4; k = k + 1) begin
          product_a[32*k+:32] = m_product_q[k][31:0];
        end
      end
      NK_SEW_32: product_a[63:0] = sum_a[63:0];
      default:   product_a[63:0] = {sum_a[15:0], row_sum_q[15:0], row_low1_q, row_low0_q};
    endcase
  end

  // ---------------------------------------------------------------- A registers
  reg                     a_valid_q;
  reg                     a_last_q;
  reg [              1:0] a_pass_q;
  reg [     NK_SEW_W-1:0] a_sew_q;
  reg                     a_wide_q;
  reg                     a_acc_q;
  reg                     a_neg_q;
  reg [              1:0] a_kind_q;
  reg [    NK_VXRM_W-1:0] a_vxrm_q;
  reg [NK_VRF_ADDR_W-1:0] a_vd_q;
  reg [              7:0] a_en_q;
  reg [            127:0] a_pair_q;
  reg [            127:0] a_product_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_last_q  <= 1'b0;
      a_pass_q  <= 2'd0;
      a_sew_q   <= NK_SEW_8;
      a_wide_q  <= 1'b0;
    end else begin
      a_valid_q <= m_valid_q;
      if (m_valid_q) begin
        a_last_q <= m_last_q;
        a_pass_q <= m_pass_q;
        a_sew_q  <= m_sew_q;
        a_wide_q <= m_wide_q;
      end
    end
  end

  nk_clk_gate u_a_gate (
      .clk_i(clk_i),
      .en_i (m_valid_q),
      .clk_o(clk_a)
  );

  always @(posedge clk_a) begin
    a_acc_q     <= m_acc_q;
    a_neg_q     <= m_neg_q;
    a_kind_q    <= m_kind_q;
    a_vxrm_q    <= m_vxrm_q;
    a_vd_q      <= m_vd_q;
    a_en_q      <= m_en_q;
    a_pair_q    <= m_pair_q;
    a_product_q <= product_a;
  end

  // ==========================================================================
  // R: accumulate, round and saturate
  // ==========================================================================

  // A pass forms its results in a frame of up to four elements, which is
  // repeated across both destination words, so no pass needs its own
  // placement. The enables of the pass pick the right copy, and one SIMD
  // add at the destination width serves accumulation, negation and the
  // rounding increment of vsmul.
  wire [NK_SEW_W-1:0] dest_ew = a_wide_q ? a_sew_q + 2'd1 : a_sew_q;
  wire [127:0] old_pair = {a_pair_q[127:64], a_wide_q ? a_pair_q[63:0] : a_pair_q[127:64]};
  wire [127:0] addend = !a_acc_q ? 128'd0 : a_wide_q ? a_pair_q : {64'd0, a_pair_q[63:0]};

  reg [127:0] frame;
  reg [127:0] term;
  reg [7:0] active;
  reg [3:0] round4;
  reg [3:0] sat4;
  reg [15:0] round_bits;
  reg [7:0] sat_bits;
  reg [15:0] part16;
  reg [31:0] part32;
  reg [63:0] part64;

  always @* begin
    frame  = 128'd0;
    active = 8'd0;
    round4 = 4'd0;
    sat4   = 4'd0;
    part16 = 16'd0;
    part32 = 32'd0;
    part64 = 64'd0;
    case (a_sew_q)
      NK_SEW_8: begin
        for (k = 0; k < 4; k = k + 1) begin
          part16 = a_product_q[16*k+:16];
          active[4*a_pass_q[0]+k] = 1'b1;
          if (a_wide_q) begin
            frame[16*k+:16] = part16;
          end else begin
            case (a_kind_q)
              KIND_HIGH: frame[8*k+:8] = part16[15:8];
              KIND_SMUL: frame[8*k+:8] = part16[14:7];
              default:   frame[8*k+:8] = part16[7:0];
            endcase
          end
          round4[k] = round_inc(a_vxrm_q, part16[7], part16[6], |part16[5:0]);
          sat4[k]   = part16[14] & !part16[15];
        end
      end
      NK_SEW_16: begin
        for (k = 0; k < 4; k = k + 1) begin
          part32 = a_product_q[32*k+:32];
          active[k] = 1'b1;
          if (a_wide_q) begin
            frame[32*k+:32] = part32;
          end else begin
            case (a_kind_q)
              KIND_HIGH: frame[16*k+:16] = part32[31:16];
              KIND_SMUL: frame[16*k+:16] = part32[30:15];
              default:   frame[16*k+:16] = part32[15:0];
            endcase
          end
          round4[k] = round_inc(a_vxrm_q, part32[15], part32[14], |part32[13:0]);
          sat4[k]   = part32[30] & !part32[31];
        end
      end
      NK_SEW_32: begin
        part64 = a_product_q[63:0];
        active[{2'd0, a_pass_q[0]}] = 1'b1;
        if (a_wide_q) begin
          frame[63:0] = part64;
        end else begin
          case (a_kind_q)
            KIND_HIGH: frame[31:0] = part64[63:32];
            KIND_SMUL: frame[31:0] = part64[62:31];
            default:   frame[31:0] = part64[31:0];
          endcase
        end
        round4[0] = round_inc(a_vxrm_q, part64[31], part64[30], |part64[29:0]);
        sat4[0]   = part64[62] & !part64[63];
      end
      default: begin
        // Only the last of the four passes holds the whole low half.
        active[0]   = a_last_q;
        frame[63:0] = a_product_q[63:0];
      end
    endcase

    // Frames of 32, 64 and 128 bits.
    if ((a_sew_q == NK_SEW_16) && a_wide_q) begin
      term = frame;
    end else if (((a_sew_q == NK_SEW_8) || (a_sew_q == NK_SEW_32)) && !a_wide_q) begin
      term = {4{frame[31:0]}};
    end else begin
      term = {2{frame[63:0]}};
    end

    // Rounding and saturation only for vsmul, which is never widening and
    // never at SEW 64.
    case (a_sew_q)
      NK_SEW_8: begin
        round_bits = {4{round4}};
        sat_bits   = {2{sat4}};
      end
      NK_SEW_16: begin
        round_bits = {8'd0, {2{round4}}};
        sat_bits   = {4'd0, sat4};
      end
      NK_SEW_32: begin
        round_bits = {12'd0, {4{round4[0]}}};
        sat_bits   = {8{sat4[0]}};
      end
      default: begin
        round_bits = 16'd0;
        sat_bits   = 8'd0;
      end
    endcase
    if (a_kind_q != KIND_SMUL) begin
      round_bits = 16'd0;
      sat_bits   = 8'd0;
    end
  end

  wire [127:0] sum_r;
  wire [ 15:0] unused_carry;

  nk_lane_add #(
      .BYTES(16)
  ) u_add (
      .ew_i  (dest_ew),
      .a_i   (a_neg_q ? ~term : term),
      .b_i   (addend),
      .cin_i (a_neg_q ? 16'hffff : round_bits),
      .sum_o (sum_r),
      .cout_o(unused_carry)
  );

  // ---------------------------------------------------------------- merge over passes
  reg [127:0] result_q;
  reg sat_q;

  wire [7:0] write_slots = a_en_q & active;
  wire [7:0] sat_slots = write_slots & sat_bits;
  wire [127:0] keep = wide_bits(write_slots, dest_ew);
  wire [127:0] saturated = wide_bits(sat_slots, dest_ew);
  wire [127:0] max_positive = ~wide_msbs(dest_ew);
  wire [127:0] clipped = (sum_r & ~saturated) | (max_positive & saturated);
  wire [127:0] base = (a_pass_q == 2'd0) ? old_pair : result_q;
  wire [127:0] result_r = (clipped & keep) | (base & ~keep);
  wire sat_r = ((a_pass_q != 2'd0) && sat_q) || (|sat_slots);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else if (a_valid_q) begin
      sat_q <= sat_r;
    end
  end

  nk_clk_gate u_r_gate (
      .clk_i(clk_i),
      .en_i (a_valid_q),
      .clk_o(clk_r)
  );

  always @(posedge clk_r) begin
    result_q <= result_r;
  end

  // ---------------------------------------------------------------- write queue push
  assign wq_push_o  = a_valid_q && a_last_q;
  assign wq_we_o    = a_wide_q ? 2'b11 : 2'b01;
  assign wq_vd_o    = a_vd_q;
  assign wq_data_o  = result_r;
  assign wq_sat_o   = sat_r;

  // ---------------------------------------------------------------- status
  assign inflight_o = {1'b0, m_valid_q && m_last_q} + {1'b0, a_valid_q && a_last_q};
  assign idle_o     = (pass_q == 2'd0) && !m_valid_q && !a_valid_q;

  wire unused_bits = ^unused_carry;

endmodule
