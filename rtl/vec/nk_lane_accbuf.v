// ============================================================================
// nk_lane_accbuf.v : copy of recent MAC destination words
// ============================================================================

module nk_lane_accbuf (
    clk_i,
    rst_ni,
    mac_valid_i,
    mac_addr_i,
    mac_data_i,
    other_valid_i,
    other_addr_i,
    rd_addr_i,
    rd_hit_o,
    rd_data_o
);

  `include "nk_vec.vh"

  parameter OTHERS = 3;

  localparam ENTRIES = 16;
  localparam INDEX_W = 4;
  localparam TAG_W = NK_VRF_ADDR_W - INDEX_W;

  input wire clk_i;
  input wire rst_ni;
  input wire [1:0] mac_valid_i;
  input wire [2*NK_VRF_ADDR_W-1:0] mac_addr_i;
  input wire [2*NK_LANE_W-1:0] mac_data_i;
  input wire [OTHERS-1:0] other_valid_i;
  input wire [OTHERS*NK_VRF_ADDR_W-1:0] other_addr_i;
  input wire [2*NK_VRF_ADDR_W-1:0] rd_addr_i;
  output wire [1:0] rd_hit_o;
  output wire [2*NK_LANE_W-1:0] rd_data_o;

  reg     [          ENTRIES-1:0] valid_q;
  wire    [    ENTRIES*TAG_W-1:0] tag_all;
  wire    [ENTRIES*NK_LANE_W-1:0] data_all;

  // ---------------------------------------------------------------- writes
  // Only MAC writes allocate. Even entries are filled from the first MAC
  // port and odd entries from the second, which carries the odd word of a
  // widening result, so no entry has two sources. A first-port write of an
  // odd word (a single-width result) drops the entry of its index, and any
  // other write to a held word drops it. The next read of a dropped word
  // goes to the banks.
  wire    [          INDEX_W-1:0] mac0_index = mac_addr_i[0+:INDEX_W];
  wire    [          INDEX_W-1:0] mac1_index = mac_addr_i[NK_VRF_ADDR_W+:INDEX_W];
  reg     [          ENTRIES-1:0] fill;
  reg     [          ENTRIES-1:0] drop;
  integer                         entry;
  integer                         port;

  always @* begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (entry % 2 == 0) begin
        fill[entry] = mac_valid_i[0] && (mac0_index == entry[INDEX_W-1:0]);
        drop[entry] = 1'b0;
      end else begin
        fill[entry] = mac_valid_i[1] && (mac1_index == entry[INDEX_W-1:0]);
        drop[entry] = mac_valid_i[0] && (mac0_index == entry[INDEX_W-1:0]);
      end
      for (port = 0; port < OTHERS; port = port + 1) begin
        if (other_valid_i[port] &&
            (other_addr_i[port*NK_VRF_ADDR_W+:INDEX_W] == entry[INDEX_W-1:0]) &&
            (other_addr_i[port*NK_VRF_ADDR_W+INDEX_W+:TAG_W] == tag_all[entry*TAG_W+:TAG_W])) begin
          drop[entry] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {ENTRIES{1'b0}};
    end else begin
      valid_q <= (valid_q & ~drop) | fill;
    end
  end

  // Each entry has its own clock gate, which replaces a load multiplexer on
  // every stored bit.
  genvar slot;
  generate
    for (slot = 0; slot < ENTRIES; slot = slot + 1) begin : g_entry
      localparam SOURCE = slot % 2;
      wire                 clk_entry;
      reg  [    TAG_W-1:0] tag_q;
      reg  [NK_LANE_W-1:0] data_q;

      nk_clk_gate u_gate (
          .clk_i(clk_i),
          .en_i (fill[slot]),
          .clk_o(clk_entry)
      );

      always @(posedge clk_entry) begin
        tag_q  <= mac_addr_i[SOURCE*NK_VRF_ADDR_W+INDEX_W+:TAG_W];
        data_q <= mac_data_i[SOURCE*NK_LANE_W+:NK_LANE_W];
      end

      assign tag_all[slot*TAG_W+:TAG_W] = tag_q;
      assign data_all[slot*NK_LANE_W+:NK_LANE_W] = data_q;
    end
  endgenerate

  // ---------------------------------------------------------------- lookups
  // The first read looks only at the even entries, so an odd word there is
  // read from the banks. The second read is always the odd word of a
  // widening destination.
  wire [  INDEX_W-1:0] low_index = rd_addr_i[0+:INDEX_W];
  wire [  INDEX_W-1:0] high_index = {rd_addr_i[NK_VRF_ADDR_W+1+:INDEX_W-1], 1'b1};
  wire [    TAG_W-1:0] low_tag = rd_addr_i[INDEX_W+:TAG_W];
  wire [    TAG_W-1:0] high_tag = rd_addr_i[NK_VRF_ADDR_W+INDEX_W+:TAG_W];

  // Both lookups decode their index once and pick the entry with one AND-OR
  // level, which is far smaller than a binary multiplexer tree per bit.
  reg  [          1:0] hit;
  reg  [NK_LANE_W-1:0] low_data;
  reg  [NK_LANE_W-1:0] high_data;

  always @* begin
    hit       = 2'b00;
    low_data  = {NK_LANE_W{1'b0}};
    high_data = {NK_LANE_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if ((entry % 2 == 0) && (low_index == entry[INDEX_W-1:0])) begin
        hit[0]   = valid_q[entry] && (tag_all[entry*TAG_W+:TAG_W] == low_tag);
        low_data = low_data | data_all[entry*NK_LANE_W+:NK_LANE_W];
      end
      if ((entry % 2 == 1) && (high_index == entry[INDEX_W-1:0])) begin
        hit[1]    = valid_q[entry] && (tag_all[entry*TAG_W+:TAG_W] == high_tag);
        high_data = high_data | data_all[entry*NK_LANE_W+:NK_LANE_W];
      end
    end
  end

  assign rd_hit_o  = hit;
  assign rd_data_o = {high_data, low_data};

  wire unused_bits = rd_addr_i[NK_VRF_ADDR_W];

endmodule
