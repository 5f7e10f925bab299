// ============================================================================
// nk_ep_buf.v : edge node ejection buffers and credit return
// ============================================================================

module nk_ep_buf (
    clk_i,
    rst_ni,
    in_flit_valid_i,
    in_flit_i,
    in_credit_valid_o,
    in_credit_vc_o,
    head_o,
    count_o,
    pop_i
);

  `include "nk_noc.vh"

  // The network whose flits are kept: requests at nk_part and nk_axi,
  // responses at nk_lhm.
  parameter VNET = NK_VNET_REQ;

  localparam VCS = NK_VCS_PER_VNET;
  localparam ENTRY_W = NK_PAYLOAD_W + NK_F_TYPE_W;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;

  input wire clk_i;
  input wire rst_ni;
  input wire in_flit_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  output wire in_credit_valid_o;
  output wire [NK_VCID_W-1:0] in_credit_vc_o;
  output wire [VCS*ENTRY_W-1:0] head_o;
  output wire [VCS*COUNT_W-1:0] count_o;
  input wire [VCS-1:0] pop_i;

  // ==========================================================================
  // Buffers, one per VC
  // ==========================================================================

  wire in_vnet;
  wire in_vc;

  assign in_vnet = in_flit_i[NK_F_VNET];
  assign in_vc   = in_flit_i[NK_F_VC];

  genvar v;
  genvar e;
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_vc
      wire [NK_VC_DEPTH*ENTRY_W-1:0] entries;
      reg  [              PTR_W-1:0] wr_q;
      reg  [              PTR_W-1:0] rd_q;
      reg  [            COUNT_W-1:0] count_q;
      wire                           push;

      assign push = in_flit_valid_i && (in_vnet == VNET) && (in_vc == v);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_q    <= {PTR_W{1'b0}};
          rd_q    <= {PTR_W{1'b0}};
          count_q <= {COUNT_W{1'b0}};
        end else begin
          if (push) begin
            wr_q <= wr_q + 1'b1;
          end
          if (pop_i[v]) begin
            rd_q <= rd_q + 1'b1;
          end
          if (push && !pop_i[v]) begin
            count_q <= count_q + 1'b1;
          end else if (!push && pop_i[v]) begin
            count_q <= count_q - 1'b1;
          end
        end
      end

      // Every entry loads through a clock gate of its own
      for (e = 0; e < NK_VC_DEPTH; e = e + 1) begin : g_entry
        localparam [PTR_W-1:0] INDEX = e;
        wire               clk_entry;
        reg  [ENTRY_W-1:0] flit_q;

        nk_clk_gate u_gate (
            .clk_i(clk_i),
            .en_i (push && (wr_q == INDEX)),
            .clk_o(clk_entry)
        );

        always @(posedge clk_entry) begin
          flit_q <= in_flit_i[ENTRY_W-1:0];
        end

        assign entries[e*ENTRY_W+:ENTRY_W] = flit_q;
      end

      assign head_o[v*ENTRY_W+:ENTRY_W]  = entries[rd_q*ENTRY_W+:ENTRY_W];
      assign count_o[v*COUNT_W+:COUNT_W] = count_q;
    end
  endgenerate

  // ==========================================================================
  // Credit return
  // ==========================================================================

  // One credit per cycle goes back, in rotating order among the VCs that are
  // owed one, so that pops of both VCs in one cycle are paid back over two
  // cycles.
  // Flits of the other network are never addressed to this node. They are
  // dropped here and their credits are paid back the same way.
  reg [  COUNT_W-1:0] owed_q         [0:NK_VCS-1];
  reg [  COUNT_W-1:0] owed_sum       [0:NK_VCS-1];
  reg [   NK_VCS-1:0] owed_any;
  reg [NK_VCID_W-1:0] ret_ptr_q;
  reg [NK_VCID_W-1:0] ret_vc;
  reg [NK_VCID_W-1:0] ret_c;
  reg                 ret_valid;
  reg                 credit_valid_q;
  reg [NK_VCID_W-1:0] credit_vc_q;

  always @(*) begin : credit_pick
    integer c;
    for (c = 0; c < NK_VCS; c = c + 1) begin
      if (c[1] == VNET) begin
        owed_sum[c] = owed_q[c] + {{(COUNT_W - 1) {1'b0}}, pop_i[c[0]]};
      end else begin
        owed_sum[c] = owed_q[c] + {{(COUNT_W - 1) {1'b0}},
                                   in_flit_valid_i && in_vnet == c[1] && in_vc == c[0]};
      end
      owed_any[c] = owed_sum[c] != {COUNT_W{1'b0}};
    end
    ret_valid = 1'b0;
    ret_vc    = {NK_VCID_W{1'b0}};
    for (c = 0; c < NK_VCS; c = c + 1) begin
      ret_c = ret_ptr_q + c[NK_VCID_W-1:0];
      if (!ret_valid && owed_any[ret_c]) begin
        ret_valid = 1'b1;
        ret_vc    = ret_c;
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : credit_regs
    integer c;
    if (!rst_ni) begin
      ret_ptr_q      <= {NK_VCID_W{1'b0}};
      credit_valid_q <= 1'b0;
      credit_vc_q    <= {NK_VCID_W{1'b0}};
      for (c = 0; c < NK_VCS; c = c + 1) begin
        owed_q[c] <= {COUNT_W{1'b0}};
      end
    end else begin
      credit_valid_q <= ret_valid;
      if (ret_valid) begin
        credit_vc_q <= ret_vc;
        ret_ptr_q   <= ret_vc + 1'b1;
      end
      for (c = 0; c < NK_VCS; c = c + 1) begin
        owed_q[c] <= owed_sum[c] - {{(COUNT_W - 1) {1'b0}},
                                    ret_valid && ret_vc == c[NK_VCID_W-1:0]};
      end
    end
  end

  assign in_credit_valid_o = credit_valid_q;
  assign in_credit_vc_o    = credit_vc_q;

endmodule
