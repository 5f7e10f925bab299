// ============================================================================
// nk_lane_accbuf.v : copy of recent MAC destination words
// ============================================================================

module nk_lane_accbuf (
    clk_i,
    rst_ni,
    wr_valid_i,
    wr_alloc_i,
    wr_addr_i,
    wr_data_i,
    rd_addr_i,
    rd_hit_o,
    rd_data_o
);

  `include "nk_vec.vh"

  parameter WRITERS = 2;
  parameter READS = 2;

  localparam ENTRIES = 16;
  localparam INDEX_W = 4;
  localparam TAG_W = NK_VRF_ADDR_W - INDEX_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [WRITERS-1:0] wr_valid_i;
  input wire [WRITERS-1:0] wr_alloc_i;
  input wire [WRITERS*NK_VRF_ADDR_W-1:0] wr_addr_i;
  input wire [WRITERS*NK_LANE_W-1:0] wr_data_i;
  input wire [READS*NK_VRF_ADDR_W-1:0] rd_addr_i;
  output wire [READS-1:0] rd_hit_o;
  output wire [READS*NK_LANE_W-1:0] rd_data_o;

  reg     [          ENTRIES-1:0] valid_q;
  reg     [            TAG_W-1:0] tag_q       [0:ENTRIES-1];
  reg     [        NK_LANE_W-1:0] data_q      [0:ENTRIES-1];

  // ---------------------------------------------------------------- snoop every VRF write
  // MAC writes allocate an entry, and any other write to a held word updates
  // it, so the copy always equals the banks.
  reg     [          ENTRIES-1:0] update;
  reg     [    ENTRIES*TAG_W-1:0] update_tag;
  reg     [ENTRIES*NK_LANE_W-1:0] update_data;
  reg     [          INDEX_W-1:0] index;
  reg     [            TAG_W-1:0] tag;
  integer                         entry;
  integer                         port;

  always @* begin
    update      = {ENTRIES{1'b0}};
    update_tag  = {(ENTRIES * TAG_W) {1'b0}};
    update_data = {(ENTRIES * NK_LANE_W) {1'b0}};
    for (port = 0; port < WRITERS; port = port + 1) begin
      index = wr_addr_i[port*NK_VRF_ADDR_W+:INDEX_W];
      tag   = wr_addr_i[port*NK_VRF_ADDR_W+INDEX_W+:TAG_W];
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (wr_valid_i[port] && ({1'b0, index} == entry[INDEX_W:0]) &&
            (wr_alloc_i[port] || (valid_q[entry] && (tag_q[entry] == tag)))) begin
          update[entry] = 1'b1;
          update_tag[entry*TAG_W+:TAG_W] = tag;
          update_data[entry*NK_LANE_W+:NK_LANE_W] = wr_data_i[port*NK_LANE_W+:NK_LANE_W];
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {ENTRIES{1'b0}};
    end else begin
      valid_q <= valid_q | update;
    end
  end

  always @(posedge clk_i) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (update[entry]) begin
        tag_q[entry]  <= update_tag[entry*TAG_W+:TAG_W];
        data_q[entry] <= update_data[entry*NK_LANE_W+:NK_LANE_W];
      end
    end
  end

  // ---------------------------------------------------------------- lookups
  genvar read;
  generate
    for (read = 0; read < READS; read = read + 1) begin : g_read
      wire [INDEX_W-1:0] rd_index = rd_addr_i[read*NK_VRF_ADDR_W+:INDEX_W];
      wire [  TAG_W-1:0] rd_tag = rd_addr_i[read*NK_VRF_ADDR_W+INDEX_W+:TAG_W];
      assign rd_hit_o[read] = valid_q[rd_index] && (tag_q[rd_index] == rd_tag);
      assign rd_data_o[read*NK_LANE_W+:NK_LANE_W] = data_q[rd_index];
    end
  endgenerate

endmodule
