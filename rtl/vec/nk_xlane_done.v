// ============================================================================
// nk_xlane_done.v : merges per-lane completions into element-group dones
// ============================================================================

module nk_xlane_done (
    clk_i,
    rst_ni,
    lane_map_i,
    issue_i,
    issue_tag_i,
    lane_done_i,
    lane_sat_i,
    room_o,
    done_o,
    done_tag_o,
    done_sat_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  // A port without saturation or tags only counts completions per lane.
  parameter TAGGED = 1;

  localparam DEPTH = 16;
  localparam CNT_W = 5;

  input wire clk_i;
  input wire rst_ni;
  input wire [NK_LN_MAP_W-1:0] lane_map_i;
  input wire issue_i;
  input wire [NK_LN_TAG_W-1:0] issue_tag_i;
  input wire [NK_LANE_SLOTS-1:0] lane_done_i;
  input wire [NK_LANE_SLOTS-1:0] lane_sat_i;
  output wire room_o;
  output wire done_o;
  output wire [NK_LN_TAG_W-1:0] done_tag_o;
  output wire done_sat_o;

  wire [NK_LANES-1:0] avail;
  wire [NK_LANES-1:0] sat;
  reg  [   CNT_W-1:0] outstanding_q;

  // ---------------------------------------------------------------- one bypass queue per logical lane
  // Lanes finish the same micro-operations in the same order, but not in
  // the same cycle. Each lane's completions wait here until every lane has
  // finished that micro-operation.
  genvar lane;
  generate
    for (lane = 0; lane < NK_LANES; lane = lane + 1) begin : g_lane
      wire [NK_LANE_IDX_W-1:0] slot = lane_map_i[lane*NK_LANE_IDX_W+:NK_LANE_IDX_W];
      wire in_done = lane_done_i[slot];

      if (TAGGED != 0) begin : g_sat
        wire empty;
        wire fifo_head;
        wire unused_full;

        nk_lane_fifo #(
            .WIDTH(1),
            .DEPTH(DEPTH)
        ) u_fifo (
            .clk_i      (clk_i),
            .rst_ni     (rst_ni),
            .push_i     (in_done && !(done_o && empty)),
            .push_data_i(lane_sat_i[slot]),
            .pop_i      (done_o && !empty),
            .head_o     (fifo_head),
            .full_o     (unused_full),
            .empty_o    (empty)
        );

        assign avail[lane] = !empty || in_done;
        assign sat[lane]   = empty ? lane_sat_i[slot] : fifo_head;
      end else begin : g_count
        reg [CNT_W-1:0] count_q;

        always @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            count_q <= {CNT_W{1'b0}};
          end else if (in_done != done_o) begin
            count_q <= in_done ? count_q + 1'b1 : count_q - 1'b1;
          end
        end

        assign avail[lane] = (count_q != {CNT_W{1'b0}}) || in_done;
        assign sat[lane]   = 1'b0;
      end
    end
  endgenerate

  assign done_o     = &avail;
  assign done_sat_o = |sat;

  // ---------------------------------------------------------------- tags in issue order
  generate
    if (TAGGED != 0) begin : g_tags
      wire unused_full;
      wire unused_empty;

      nk_lane_fifo #(
          .WIDTH(NK_LN_TAG_W),
          .DEPTH(DEPTH)
      ) u_tags (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .push_i     (issue_i),
          .push_data_i(issue_tag_i),
          .pop_i      (done_o),
          .head_o     (done_tag_o),
          .full_o     (unused_full),
          .empty_o    (unused_empty)
      );
    end else begin : g_no_tags
      assign done_tag_o = {NK_LN_TAG_W{1'b0}};

      wire unused_bits = ^{issue_tag_i, lane_sat_i};
    end
  endgenerate

  // ---------------------------------------------------------------- issue limit
  // Every lane queue holds at most the micro-operations still outstanding, so
  // bounding those keeps the queues from overflowing.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= {CNT_W{1'b0}};
    end else if (issue_i != done_o) begin
      outstanding_q <= issue_i ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  assign room_o = (outstanding_q < DEPTH);

endmodule
