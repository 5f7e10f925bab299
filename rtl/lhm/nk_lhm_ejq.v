// ============================================================================
// nk_lhm_ejq.v : ejection buffers of one virtual network
// ============================================================================

module nk_lhm_ejq (
    clk_i,
    rst_ni,
    in_flit_valid_i,
    in_flit_i,
    pop_i,
    nonempty_o,
    head_o
);

  `include "nk_noc.vh"

  parameter VNET = NK_VNET_RSP;

  localparam VCS = NK_VCS_PER_VNET;
  localparam ENTRY_W = NK_PAYLOAD_W + NK_F_TYPE_W;

  input wire clk_i;
  input wire rst_ni;
  input wire in_flit_valid_i;
  input wire [NK_FLIT_W-1:0] in_flit_i;
  input wire [VCS-1:0] pop_i;
  output wire [VCS-1:0] nonempty_o;
  output wire [VCS*ENTRY_W-1:0] head_o;

  wire in_vnet = in_flit_i[NK_F_VNET];
  wire in_vc = in_flit_i[NK_F_VC];
  wire unused_sideband = ^in_flit_i[NK_FLIT_W-1:NK_F_VC+1];

  // ---------------------------------------------------------------- one FIFO per VC
  genvar v;
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_ej
      reg [ENTRY_W-1:0] mem_q[0:NK_VC_DEPTH-1];
      reg [1:0] wr_q;
      reg [1:0] rd_q;
      reg [2:0] count_q;
      wire push = in_flit_valid_i && (in_vnet == VNET) && (in_vc == v);

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          wr_q    <= 2'd0;
          rd_q    <= 2'd0;
          count_q <= 3'd0;
        end else begin
          if (push) begin
            wr_q <= wr_q + 2'd1;
          end
          if (pop_i[v]) begin
            rd_q <= rd_q + 2'd1;
          end
          if (push && !pop_i[v]) begin
            count_q <= count_q + 3'd1;
          end else if (!push && pop_i[v]) begin
            count_q <= count_q - 3'd1;
          end
        end
      end

      always @(posedge clk_i) begin
        if (push) begin
          mem_q[wr_q] <= in_flit_i[ENTRY_W-1:0];
        end
      end

      assign nonempty_o[v]              = count_q != 3'd0;
      assign head_o[v*ENTRY_W+:ENTRY_W] = mem_q[rd_q];
    end
  endgenerate

endmodule
