// ============================================================================
// nk_lhm_hist.v : history table, drop counting and ring drain
// ============================================================================

module nk_lhm_hist (
    clk_i,
    rst_ni,
    he_valid_i,
    he_ready_o,
    he_entry_i,
    space_o,
    drop_o,
    drain_en_i,
    base_i,
    size_i,
    rdptr_i,
    hold_i,
    wp_we_i,
    wp_data_i,
    err_clr_i,
    count_o,
    outstanding_o,
    err_o,
    wrptr_o,
    irq_hist_o,
    idle_o,
    rq_valid_o,
    rq_ready_i,
    rq_addr_o,
    rq_dstx_o,
    rq_dsty_o,
    rq_tag_o,
    rq_data_o,
    rs_valid_i,
    rs_tag_i,
    rs_ok_i
);

  `include "nk_addr.vh"
  `include "nk_noc.vh"
  `include "nk_lhm.vh"

  localparam BASE_W = NK_PADDR_W - 4;
  localparam PW = NK_LHM_HIST_PTR_W;
  localparam CW = NK_LHM_HIST_CNT_W;
  localparam RW = NK_LHM_RING_W;
  localparam TAGS = NK_LHM_TAGS;
  localparam TW = NK_LHM_TAG_W;
  localparam [CW-1:0] PASS_LIMIT = NK_LHM_HIST_DEPTH - NK_LHM_FAIL_RESERVE;
  localparam [CW-1:0] START_LIMIT = NK_LHM_HIST_DEPTH - NK_LHM_FAIL_RESERVE + 1;

  input wire clk_i;
  input wire rst_ni;
  input wire he_valid_i;
  output wire he_ready_o;
  input wire [NK_HE_W-1:0] he_entry_i;
  output reg space_o;
  output wire drop_o;
  input wire drain_en_i;
  input wire [BASE_W-1:0] base_i;
  input wire [RW-1:0] size_i;
  input wire [31:0] rdptr_i;
  input wire hold_i;
  input wire wp_we_i;
  input wire [RW-1:0] wp_data_i;
  input wire err_clr_i;
  output wire [CW-1:0] count_o;
  output wire [2:0] outstanding_o;
  output reg err_o;
  output wire [RW-1:0] wrptr_o;
  output reg irq_hist_o;
  output wire idle_o;
  output wire rq_valid_o;
  input wire rq_ready_i;
  output reg [NK_PADDR_W-1:0] rq_addr_o;
  output reg [NK_NODE_X_W-1:0] rq_dstx_o;
  output reg [NK_NODE_Y_W-1:0] rq_dsty_o;
  output wire [TW-1:0] rq_tag_o;
  output reg [NK_HE_W-1:0] rq_data_o;
  input wire rs_valid_i;
  input wire [TW-1:0] rs_tag_i;
  input wire rs_ok_i;

  // ==========================================================================
  // Table pointers
  // ==========================================================================

  // Entries between head and send are outstanding, between send and write unsent.
  wire [     NK_HE_W-1:0] rdata;
  reg  [          CW-1:0] wr_q;
  reg  [          CW-1:0] send_q;
  reg  [          CW-1:0] head_q;
  reg                     in_valid_q;
  reg  [     NK_HE_W-1:0] in_entry_q;
  reg  [NK_HE_DROP_W-1:0] since_q;
  wire [          CW-1:0] used = wr_q - head_q;
  wire [          CW-1:0] held = used + {{(CW - 1) {1'b0}}, in_valid_q};

  // ---------------------------------------------------------------- intake
  // A pass is dropped unless more than two entries are free. The RAM write
  // takes the port ahead of the drain read.
  wire                    in_fail = he_entry_i[64+NK_HE_FAIL] || he_entry_i[64+NK_HE_UNTESTED];
  wire                    in_drop = !in_fail && (held >= PASS_LIMIT);
  wire                    ram_wr = in_valid_q;

  assign he_ready_o = !in_valid_q;
  assign drop_o = he_valid_i && he_ready_o && in_drop;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      since_q    <= {NK_HE_DROP_W{1'b0}};
      space_o    <= 1'b0;
    end else begin
      space_o <= held < START_LIMIT;
      if (ram_wr) begin
        in_valid_q <= 1'b0;
      end
      if (he_valid_i && he_ready_o) begin
        if (in_drop) begin
          if (since_q != {NK_HE_DROP_W{1'b1}}) begin
            since_q <= since_q + 1'b1;
          end
        end else begin
          in_valid_q <= 1'b1;
          since_q    <= {NK_HE_DROP_W{1'b0}};
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (he_valid_i && he_ready_o && !in_drop) begin
      in_entry_q                                  <= he_entry_i;
      in_entry_q[64+NK_HE_DROP_LSB+:NK_HE_DROP_W] <= since_q;
    end
  end

  // ==========================================================================
  // Ring position and tags
  // ==========================================================================

  reg [RW-1:0] ring_send_q;
  reg [RW-1:0] ring_commit_q;
  reg [TW-1:0] tag_send_q;
  reg [TW-1:0] tag_head_q;
  reg [2:0] out_q;
  reg [TAGS-1:0] done_q;
  reg [TAGS-1:0] bad_q;
  reg ring_full_q;
  reg stage_q;
  reg stage_ok_q;
  reg rd_pend_q;

  wire [RW-1:0] send_inc = ring_send_q + 1'b1;
  wire [RW-1:0] send_next = (send_inc == size_i) ? {RW{1'b0}} : send_inc;
  wire [RW-1:0] commit_inc = ring_commit_q + 1'b1;
  wire [RW-1:0] commit_next = (commit_inc == size_i) ? {RW{1'b0}} : commit_inc;
  wire size_ok = size_i > {{(RW - 1) {1'b0}}, 1'b1};
  wire any_bad = bad_q != {TAGS{1'b0}};
  wire can_drain = drain_en_i && size_ok && !err_o && !any_bad && !hold_i;
  wire tag_free = out_q != TAGS[2:0];

  // ---------------------------------------------------------------- prefetch
  wire rd_go = can_drain && !stage_q && !rd_pend_q && !ram_wr && (send_q != wr_q) && !ring_full_q;
  wire take = rq_valid_o && rq_ready_i;

  // ---------------------------------------------------------------- commit and roll back
  wire commit = (out_q != 3'd0) && done_q[tag_head_q] && !bad_q[tag_head_q];
  wire [TAGS-1:0] live = live_tags(tag_head_q, out_q);
  wire rs_live = rs_valid_i && live[rs_tag_i];
  wire settled = (done_q | ~live) == {TAGS{1'b1}};
  wire rollback = any_bad && settled && bad_q[tag_head_q];

  function automatic [TAGS-1:0] live_tags;
    input [TW-1:0] first;
    input [2:0] count;
    integer n;
    begin
      live_tags = {TAGS{1'b0}};
      for (n = 0; n < TAGS; n = n + 1) begin
        if (n < count) begin
          live_tags[first+n[TW-1:0]] = 1'b1;
        end
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_q          <= {CW{1'b0}};
      send_q        <= {CW{1'b0}};
      head_q        <= {CW{1'b0}};
      ring_send_q   <= {RW{1'b0}};
      ring_commit_q <= {RW{1'b0}};
      tag_send_q    <= {TW{1'b0}};
      tag_head_q    <= {TW{1'b0}};
      out_q         <= 3'd0;
      done_q        <= {TAGS{1'b0}};
      bad_q         <= {TAGS{1'b0}};
      ring_full_q   <= 1'b1;
      stage_q       <= 1'b0;
      stage_ok_q    <= 1'b0;
      rd_pend_q     <= 1'b0;
      err_o         <= 1'b0;
      irq_hist_o    <= 1'b0;
    end else begin
      irq_hist_o  <= commit;
      ring_full_q <= !size_ok || ({{(32 - RW) {1'b0}}, send_next} == rdptr_i);
      if (ram_wr) begin
        wr_q <= wr_q + 1'b1;
      end

      // Prefetch into the stage, checked for a reachable address
      rd_pend_q <= rd_go;
      if (rd_pend_q) begin
        stage_q    <= 1'b1;
        stage_ok_q <= rq_addr_ok(rq_addr_o);
      end
      if (stage_q && !stage_ok_q) begin
        stage_q <= 1'b0;
        err_o   <= 1'b1;
      end
      if (!can_drain || take) begin
        stage_q <= 1'b0;
      end

      // Send
      if (take) begin
        send_q      <= send_q + 1'b1;
        ring_send_q <= send_next;
        tag_send_q  <= tag_send_q + 1'b1;
      end

      // Answers
      if (rs_live) begin
        done_q[rs_tag_i] <= 1'b1;
        bad_q[rs_tag_i]  <= !rs_ok_i;
      end
      if (rs_live && !rs_ok_i) begin
        err_o <= 1'b1;
      end
      if (commit) begin
        head_q             <= head_q + 1'b1;
        ring_commit_q      <= commit_next;
        tag_head_q         <= tag_head_q + 1'b1;
        done_q[tag_head_q] <= 1'b0;
      end
      out_q <= out_q + {2'd0, take} - {2'd0, commit};

      // Resend from the oldest entry once every write has answered
      if (rollback) begin
        send_q      <= head_q;
        ring_send_q <= ring_commit_q;
        tag_send_q  <= tag_head_q;
        out_q       <= 3'd0;
        done_q      <= {TAGS{1'b0}};
        bad_q       <= {TAGS{1'b0}};
      end

      if (err_clr_i) begin
        err_o <= 1'b0;
      end
      if (wp_we_i && !drain_en_i && (out_q == 3'd0)) begin
        ring_send_q   <= wp_data_i;
        ring_commit_q <= wp_data_i;
      end
    end
  end

  // ---------------------------------------------------------------- request payload
  function automatic rq_addr_ok;
    input [NK_PADDR_W-1:0] addr;
    begin
      rq_addr_ok = (addr[NK_PADDR_W-1:NK_SMEM_SIZE_LOG] == NK_SMEM_BASE[NK_PADDR_W-1:NK_SMEM_SIZE_LOG]) ||
                   (addr >= NK_DRAM_BASE);
    end
  endfunction

  always @(posedge clk_i) begin
    if (rd_go) begin
      rq_addr_o <= {base_i + {{(BASE_W - RW) {1'b0}}, ring_send_q}, 4'd0};
    end
    if (rd_pend_q) begin
      rq_data_o <= rdata;
      if (rq_addr_o >= NK_DRAM_BASE) begin
        rq_dstx_o <= NK_X_WEST;
        rq_dsty_o <= NK_Y_LHM;
      end else begin
        rq_dstx_o <= {1'b0, rq_addr_o[NK_TILE_MEM_LOG+1:NK_TILE_MEM_LOG]} + 3'd1;
        rq_dsty_o <= rq_addr_o[NK_TILE_MEM_LOG+3:NK_TILE_MEM_LOG+2];
      end
    end
  end

  // ==========================================================================
  // Table RAM
  // ==========================================================================

  nk_ram_sp #(
      .DEPTH(NK_LHM_HIST_DEPTH),
      .WIDTH(NK_HE_W)
  ) u_table (
      .clk_i  (clk_i),
      .en_i   (ram_wr || rd_go),
      .we_i   (ram_wr),
      .addr_i (ram_wr ? wr_q[PW-1:0] : send_q[PW-1:0]),
      .wdata_i(in_entry_q),
      .rdata_o(rdata)
  );

  assign rq_valid_o    = stage_q && stage_ok_q && can_drain && tag_free && !ring_full_q;
  assign rq_tag_o      = tag_send_q;
  assign count_o       = used;
  assign outstanding_o = out_q;
  assign wrptr_o       = ring_commit_q;
  assign idle_o        = out_q == 3'd0;

endmodule
