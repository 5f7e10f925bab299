// ============================================================================
// nk_xlane_done.v : merges per-lane completions into element-group dones
// ============================================================================

module nk_xlane_done (
    clk_i,
    rst_ni,
    lane_map_i,
    issue_i,
    lane_done_i,
    lane_tag_i,
    lane_sat_i,
    room_o,
    done_o,
    done_tag_o,
    done_sat_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam DEPTH = 16;
  localparam CNT_W = 5;
  localparam ENTRY = NK_LN_TAG_W + 1;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_LN_MAP_W-1:0] lane_map_i;
  input wire issue_i;
  input wire [NK_LANE_SLOTS-1:0] lane_done_i;
  input wire [NK_LANE_SLOTS*NK_LN_TAG_W-1:0] lane_tag_i;
  input wire [NK_LANE_SLOTS-1:0] lane_sat_i;
  output wire room_o;
  output wire done_o;
  output wire [NK_LN_TAG_W-1:0] done_tag_o;
  output wire done_sat_o;

  wire [NK_LANES-1:0] avail;
  wire [NK_LANES-1:0] empty;
  wire [NK_LANES*ENTRY-1:0] head;
  wire [NK_LANES-1:0] sat;
  reg [CNT_W-1:0] outstanding_q;

  // ---------------------------------------------------------------- one bypass FIFO per logical lane
  genvar lane;
  generate
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin : g_lane
      wire [NK_LANE_IDX_W-1:0] slot = lane_map_i[lane*NK_LANE_IDX_W+:NK_LANE_IDX_W];
      wire in_done = lane_done_i[slot];
      wire [ENTRY-1:0] in_data = {lane_tag_i[slot*NK_LN_TAG_W+:NK_LN_TAG_W], lane_sat_i[slot]};
      wire [ENTRY-1:0] fifo_head;
      wire unused_full;

      nk_lane_fifo #(
          .WIDTH(ENTRY),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .push_i     (in_done && !(done_o && empty[lane])),
          .push_data_i(in_data),
          .pop_i      (done_o && !empty[lane]),
          .head_o     (fifo_head),
          .full_o     (unused_full),
          .empty_o    (empty[lane])
      );

      assign avail[lane] = !empty[lane] || in_done;
      assign head[lane*ENTRY+:ENTRY] = empty[lane] ? in_data : fifo_head;
      assign sat[lane] = head[lane*ENTRY];
    end
  endgenerate

  assign done_o     = &avail;
  assign done_tag_o = head[1+:NK_LN_TAG_W];
  assign done_sat_o = |sat;

  // ---------------------------------------------------------------- issue limit
  // Every lane FIFO holds at most the micro-operations still outstanding, so
  // bounding those keeps the FIFOs from overflowing.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= {CNT_W{1'b0}};
    end else if (issue_i != done_o) begin
      outstanding_q <= issue_i ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign room_o = (outstanding_q < DEPTH);

endmodule
