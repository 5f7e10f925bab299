// ============================================================================
// nk_ni_rsp.v : request tracker, response buffer and delivery
// ============================================================================

module nk_ni_rsp (
    clk_i,
    rst_ni,
    alloc_valid_i,
    alloc_src_i,
    alloc_id_i,
    alloc_op_i,
    alloc_size_i,
    alloc_beat_i,
    alloc_ready_o,
    alloc_tag_o,
    flit_valid_i,
    flit_i,
    tprsp_valid_o,
    tprsp_ready_i,
    tprsp_src_o,
    tprsp_id_o,
    tprsp_store_o,
    tprsp_beat_o,
    tprsp_last_o,
    tprsp_data_o,
    tprsp_err_o,
    idle_o
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_mem.vh"

  localparam BEATS = 4;
  localparam BEAT_W = 2;
  localparam RAM_DEPTH = NK_TRACKER * BEATS;
  localparam RAM_AW = NK_TAG_W + BEAT_W;
  localparam DONE_W = NK_TAG_W + 1;
  localparam OUT_W = NK_SRC_W + NK_VLSU_ID_W + 1 + BEAT_W + 1 + 1;

  input wire clk_i;
  input wire rst_ni;
  input wire alloc_valid_i;
  input wire [NK_SRC_W-1:0] alloc_src_i;
  input wire [NK_VLSU_ID_W-1:0] alloc_id_i;
  input wire [NK_OP_W-1:0] alloc_op_i;
  input wire [NK_SIZE_W-1:0] alloc_size_i;
  input wire [BEAT_W-1:0] alloc_beat_i;
  output wire alloc_ready_o;
  output reg [NK_TAG_W-1:0] alloc_tag_o;
  input wire flit_valid_i;
  input wire [NK_FLIT_W-1:0] flit_i;
  output wire tprsp_valid_o;
  input wire tprsp_ready_i;
  output wire [NK_SRC_W-1:0] tprsp_src_o;
  output wire [NK_VLSU_ID_W-1:0] tprsp_id_o;
  output wire tprsp_store_o;
  output wire [BEAT_W-1:0] tprsp_beat_o;
  output wire tprsp_last_o;
  output wire [NK_PAYLOAD_W-1:0] tprsp_data_o;
  output wire tprsp_err_o;
  output wire idle_o;

  // ---------------------------------------------------------------- tracker
  reg     [  NK_TRACKER-1:0] tracker_valid_q;
  reg     [  NK_TRACKER-1:0] tracker_store_q;
  reg     [  NK_TRACKER-1:0] tracker_err_q;
  reg     [    NK_SRC_W-1:0] tracker_src_q   [0:NK_TRACKER-1];
  reg     [NK_VLSU_ID_W-1:0] tracker_id_q    [0:NK_TRACKER-1];
  reg     [      BEAT_W-1:0] tracker_first_q [0:NK_TRACKER-1];
  reg     [      BEAT_W-1:0] tracker_more_q  [0:NK_TRACKER-1];

  integer                    entry;

  always @(*) begin
    alloc_tag_o = {NK_TAG_W{1'b0}};
    for (entry = NK_TRACKER - 1; entry >= 0; entry = entry - 1) begin
      if (!tracker_valid_q[entry]) begin
        alloc_tag_o = entry[NK_TAG_W-1:0];
      end
    end
  end

  assign alloc_ready_o = !(&tracker_valid_q);
  assign idle_o        = !(|tracker_valid_q);

  // First beat and number of further beats, in 64-byte block lanes.
  reg [BEAT_W-1:0] alloc_first;
  reg [BEAT_W-1:0] alloc_more;

  always @(*) begin
    case (alloc_size_i)
      NK_SZ_64: begin
        alloc_first = 2'd0;
        alloc_more  = 2'd3;
      end
      NK_SZ_32: begin
        alloc_first = {alloc_beat_i[1], 1'b0};
        alloc_more  = 2'd1;
      end
      default: begin
        alloc_first = alloc_beat_i;
        alloc_more  = 2'd0;
      end
    endcase
    if (alloc_op_i == NK_OP_WRITE) begin
      alloc_more = 2'd0;
    end
  end

  // ---------------------------------------------------------------- response intake
  wire [NK_F_TYPE_W-1:0] in_type = flit_i[NK_F_TYPE_LSB+:NK_F_TYPE_W];
  wire in_level = flit_i[NK_F_VC];
  wire [NK_TAG_W-1:0] in_tag = flit_i[NK_H_TAG_LSB+:NK_H_TAG_W];
  wire [NK_STATUS_W-1:0] in_status = flit_i[NK_H_STATUS_LSB+:NK_H_STATUS_W];
  wire in_head = (in_type == NK_FT_HEAD) || (in_type == NK_FT_SINGLE);
  wire in_single = (in_type == NK_FT_SINGLE);
  wire in_tail = (in_type == NK_FT_TAIL) || in_single;

  // A VC level carries one packet at a time, and body flits take the tag of
  // their head.
  reg [NK_TAG_W-1:0] cur_tag_q[0:1];
  reg [BEAT_W-1:0] cur_beat_q[0:1];

  wire [NK_TAG_W-1:0] wr_tag = in_head ? in_tag : cur_tag_q[in_level];
  wire [BEAT_W-1:0] wr_beat = in_head ? tracker_first_q[in_tag] : cur_beat_q[in_level];
  wire [63:0] in_word = flit_i[NK_H_DATA_LSB+:NK_WORD_W];
  wire [NK_PAYLOAD_W-1:0] wr_data = in_single ? {in_word, in_word} : flit_i[NK_PAYLOAD_W-1:0];
  wire ram_we = flit_valid_i && (in_single || !in_head) && !tracker_store_q[wr_tag];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_tag_q[0]  <= {NK_TAG_W{1'b0}};
      cur_tag_q[1]  <= {NK_TAG_W{1'b0}};
      cur_beat_q[0] <= {BEAT_W{1'b0}};
      cur_beat_q[1] <= {BEAT_W{1'b0}};
    end else if (flit_valid_i) begin
      cur_tag_q[in_level] <= wr_tag;
      if (in_head && !in_single) begin
        cur_beat_q[in_level] <= tracker_first_q[in_tag];
      end else begin
        cur_beat_q[in_level] <= wr_beat + 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------- response buffer
  wire                    rd_en;
  wire [      RAM_AW-1:0] rd_addr;
  wire [NK_PAYLOAD_W-1:0] rd_data;

  nk_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(NK_PAYLOAD_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (rd_en),
      .raddr_i(rd_addr),
      .rdata_o(rd_data),
      .we_i   (ram_we),
      .waddr_i({wr_tag, wr_beat}),
      .wdata_i(wr_data)
  );

  // ---------------------------------------------------------------- completion queue
  reg [NK_TAG_W-1:0] done_q[0:NK_TRACKER-1];
  reg [NK_TAG_W-1:0] done_wptr_q;
  reg [NK_TAG_W-1:0] done_rptr_q;
  reg [DONE_W-1:0] done_count_q;

  wire done_push = flit_valid_i && in_tail;
  wire done_pop;
  wire [NK_TAG_W-1:0] done_head = done_q[done_rptr_q];

  always @(posedge clk_i) begin
    if (done_push) begin
      done_q[done_wptr_q] <= wr_tag;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wptr_q  <= {NK_TAG_W{1'b0}};
      done_rptr_q  <= {NK_TAG_W{1'b0}};
      done_count_q <= {DONE_W{1'b0}};
    end else begin
      if (done_push) begin
        done_wptr_q <= done_wptr_q + 1'b1;
      end
      if (done_pop) begin
        done_rptr_q <= done_rptr_q + 1'b1;
      end
      done_count_q <= done_count_q + {{(DONE_W - 1) {1'b0}}, done_push} -
                      {{(DONE_W - 1) {1'b0}}, done_pop};
    end
  end

  // ---------------------------------------------------------------- delivery
  reg                 deliver_active_q;
  reg  [NK_TAG_W-1:0] deliver_tag_q;
  reg  [  BEAT_W-1:0] deliver_beat_q;
  reg  [  BEAT_W-1:0] deliver_left_q;
  reg                 rd_valid_q;
  reg  [   OUT_W-1:0] rd_meta_q;
  reg  [         1:0] out_count_q;

  wire                out_pop = tprsp_valid_o && tprsp_ready_i;
  wire [         1:0] out_used = out_count_q + {1'b0, rd_valid_q} - {1'b0, out_pop};
  wire                cand = deliver_active_q || (done_count_q != {DONE_W{1'b0}});
  wire [NK_TAG_W-1:0] cand_tag = deliver_active_q ? deliver_tag_q : done_head;
  wire [  BEAT_W-1:0] cand_beat = deliver_active_q ? deliver_beat_q : tracker_first_q[done_head];
  wire [  BEAT_W-1:0] cand_left = deliver_active_q ? deliver_left_q : tracker_more_q[done_head];
  wire                cand_last = (cand_left == {BEAT_W{1'b0}});
  wire                issue = cand && (out_used < 2'd2);
  wire                retire = issue && cand_last;

  assign done_pop = issue && !deliver_active_q;
  assign rd_en    = issue && !tracker_store_q[cand_tag];
  assign rd_addr  = {cand_tag, cand_beat};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deliver_active_q <= 1'b0;
      deliver_tag_q    <= {NK_TAG_W{1'b0}};
      deliver_beat_q   <= {BEAT_W{1'b0}};
      deliver_left_q   <= {BEAT_W{1'b0}};
      rd_valid_q   <= 1'b0;
      rd_meta_q    <= {OUT_W{1'b0}};
    end else begin
      rd_valid_q <= issue;
      if (issue) begin
        deliver_active_q <= !cand_last;
        deliver_tag_q <= cand_tag;
        deliver_beat_q <= cand_beat + 2'd1;
        deliver_left_q <= cand_left - 2'd1;
        rd_meta_q <= {
          tracker_src_q[cand_tag],
          tracker_id_q[cand_tag],
          tracker_store_q[cand_tag],
          cand_beat,
          cand_last,
          tracker_err_q[cand_tag]
        };
      end
    end
  end

  // ---------------------------------------------------------------- tracker update
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_valid_q <= {NK_TRACKER{1'b0}};
      tracker_store_q <= {NK_TRACKER{1'b0}};
      tracker_err_q   <= {NK_TRACKER{1'b0}};
    end else begin
      if (retire) begin
        tracker_valid_q[cand_tag] <= 1'b0;
      end
      if (alloc_valid_i) begin
        tracker_valid_q[alloc_tag_o] <= 1'b1;
        tracker_store_q[alloc_tag_o] <= (alloc_op_i == NK_OP_WRITE);
        tracker_err_q[alloc_tag_o]   <= 1'b0;
      end
      if (flit_valid_i && in_head) begin
        tracker_err_q[in_tag] <= (in_status != NK_ST_OK);
      end
    end
  end

  always @(posedge clk_i) begin
    if (alloc_valid_i) begin
      tracker_src_q[alloc_tag_o]   <= alloc_src_i;
      tracker_id_q[alloc_tag_o]    <= alloc_id_i;
      tracker_first_q[alloc_tag_o] <= alloc_first;
      tracker_more_q[alloc_tag_o]  <= alloc_more;
    end
  end

  // ---------------------------------------------------------------- output queue
  // Two entries cover the read latency of the buffer and keep one beat per
  // cycle flowing while tprsp_ready_i is high.
  reg  [       OUT_W-1:0] out_meta_q                                          [0:1];
  reg  [NK_PAYLOAD_W-1:0] out_data_q                                          [0:1];
  reg                     out_wptr_q;
  reg                     out_rptr_q;

  wire                    rd_store = rd_meta_q[OUT_W-NK_SRC_W-NK_VLSU_ID_W-1];

  always @(posedge clk_i) begin
    if (rd_valid_q) begin
      out_meta_q[out_wptr_q] <= rd_meta_q;
      out_data_q[out_wptr_q] <= rd_store ? {NK_PAYLOAD_W{1'b0}} : rd_data;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wptr_q  <= 1'b0;
      out_rptr_q  <= 1'b0;
      out_count_q <= 2'd0;
    end else begin
      if (rd_valid_q) begin
        out_wptr_q <= ~out_wptr_q;
      end
      if (out_pop) begin
        out_rptr_q <= ~out_rptr_q;
      end
      out_count_q <= out_count_q + {1'b0, rd_valid_q} - {1'b0, out_pop};
    end
  end

  assign tprsp_valid_o = (out_count_q != 2'd0);
  assign {tprsp_src_o, tprsp_id_o, tprsp_store_o, tprsp_beat_o, tprsp_last_o, tprsp_err_o} =
      out_meta_q[out_rptr_q];
  assign tprsp_data_o = out_data_q[out_rptr_q];

endmodule
