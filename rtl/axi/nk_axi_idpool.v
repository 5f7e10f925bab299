// ============================================================================
// nk_axi_idpool.v : AXI ID pool and partition quotas
// ============================================================================

module nk_axi_idpool (
    clk_i,
    rst_ni,
    quota_i,
    alloc_i,
    alloc_part_i,
    free_i,
    free_id_i,
    free_part_i,
    avail_o,
    id_o,
    quota_ok_o,
    held_o
);

  `include "nk_addr.vh"
  `include "nk_cfg.vh"

  localparam IDS = 64;
  localparam ID_W = 6;
  localparam FREES = 4;
  localparam COUNT_W = NK_QUOTA_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_PARTS*NK_QUOTA_W-1:0] quota_i;
  input wire alloc_i;
  input wire [NK_PART_W-1:0] alloc_part_i;
  input wire [FREES-1:0] free_i;
  input wire [FREES*ID_W-1:0] free_id_i;
  input wire [FREES*NK_PART_W-1:0] free_part_i;
  output wire avail_o;
  output wire [ID_W-1:0] id_o;
  output wire [NK_PARTS-1:0] quota_ok_o;
  output wire [NK_PARTS-1:0] held_o;

  reg [    IDS-1:0] free_q;
  reg [    IDS-1:0] free_d;
  reg               avail_q;
  reg [   ID_W-1:0] id_q;
  reg [   ID_W-1:0] id_d;
  reg [COUNT_W-1:0] count_q [0:NK_PARTS-1];
  reg [COUNT_W-1:0] count_d [0:NK_PARTS-1];

  // ---------------------------------------------------------------- free set
  always @(*) begin : free_next
    integer i;
    free_d = free_q;
    if (alloc_i) begin
      free_d[id_q] = 1'b0;
    end
    for (i = 0; i < FREES; i = i + 1) begin
      if (free_i[i]) begin
        free_d[free_id_i[i*ID_W+:ID_W]] = 1'b1;
      end
    end
  end

  // Pick the lowest free ID a cycle ahead so the issue stage reads a flop.
  always @(*) begin : lowest_free
    integer i;
    id_d = {ID_W{1'b0}};
    for (i = IDS - 1; i >= 0; i = i - 1) begin
      if (free_d[i]) begin
        id_d = i[ID_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------- quota counters
  always @(*) begin : count_next
    integer i;
    integer p;
    for (p = 0; p < NK_PARTS; p = p + 1) begin
      count_d[p] = count_q[p];
      if (alloc_i && alloc_part_i == p[NK_PART_W-1:0]) begin
        count_d[p] = count_d[p] + 1'b1;
      end
      for (i = 0; i < FREES; i = i + 1) begin
        if (free_i[i] && free_part_i[i*NK_PART_W+:NK_PART_W] == p[NK_PART_W-1:0]) begin
          count_d[p] = count_d[p] - 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : pool_regs
    integer p;
    if (!rst_ni) begin
      free_q  <= {IDS{1'b1}};
      avail_q <= 1'b1;
      id_q    <= {ID_W{1'b0}};
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        count_q[p] <= {COUNT_W{1'b0}};
      end
    end else begin
      free_q  <= free_d;
      avail_q <= |free_d;
      id_q    <= id_d;
      for (p = 0; p < NK_PARTS; p = p + 1) begin
        count_q[p] <= count_d[p];
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  genvar g;
  generate
    for (g = 0; g < NK_PARTS; g = g + 1) begin : g_part
      assign quota_ok_o[g] = count_q[g] < quota_i[g*NK_QUOTA_W+:NK_QUOTA_W];
      assign held_o[g]     = count_q[g] != {COUNT_W{1'b0}};
    end
  endgenerate

  assign avail_o = avail_q;
  assign id_o    = id_q;

endmodule
