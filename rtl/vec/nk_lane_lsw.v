// ============================================================================
// nk_lane_lsw.v : load write queue with byte-enable merge
// ============================================================================

module nk_lane_lsw (
    clk_i,
    rst_ni,
    push_i,
    push_addr_i,
    push_data_i,
    push_be_i,
    full_o,
    empty_o,
    rreq_o,
    raddr_o,
    rgnt_i,
    bank_rdata_i,
    wreq_o,
    waddr_o,
    wdata_o,
    wgnt_i,
    done_o
);

  `include "nk_vec.vh"
  `include "nk_lane.vh"

  localparam DEPTH = NK_LN_LSQ_DEPTH;
  localparam PTR_W = $clog2(DEPTH);

  input wire clk_i;
  input wire rst_ni;
  input wire push_i;
  input wire [NK_VRF_ADDR_W-1:0] push_addr_i;
  input wire [NK_LANE_W-1:0] push_data_i;
  input wire [7:0] push_be_i;
  output wire full_o;
  output wire empty_o;
  output wire rreq_o;
  output wire [NK_VRF_ADDR_W-1:0] raddr_o;
  input wire rgnt_i;
  input wire [NK_VRF_BANKS*NK_LANE_W-1:0] bank_rdata_i;
  output wire wreq_o;
  output wire [NK_VRF_ADDR_W-1:0] waddr_o;
  output wire [NK_LANE_W-1:0] wdata_o;
  input wire wgnt_i;
  output reg done_o;

  wire [NK_VRF_ADDR_W-1:0] entry_addr                   [0:DEPTH-1];
  wire [    NK_LANE_W-1:0] entry_data                   [0:DEPTH-1];
  wire [              7:0] entry_be                     [0:DEPTH-1];
  reg  [        DEPTH-1:0] valid_q;
  reg  [        DEPTH-1:0] merge_q;
  reg  [        DEPTH-1:0] asked_q;
  reg  [          PTR_W:0] wr_ptr_q;
  reg  [          PTR_W:0] rd_ptr_q;
  reg                      ret_valid_q;
  reg  [        PTR_W-1:0] ret_idx_q;
  reg  [ NK_VRF_BANKS-1:0] ret_bank_q;

  wire [        PTR_W-1:0] wr_idx = wr_ptr_q[PTR_W-1:0];
  wire [        PTR_W-1:0] rd_idx = rd_ptr_q[PTR_W-1:0];

  assign full_o  = (wr_ptr_q[PTR_W] != rd_ptr_q[PTR_W]) && (wr_idx == rd_idx);
  assign empty_o = (wr_ptr_q == rd_ptr_q);

  // ---------------------------------------------------------------- merge read of the oldest partial entry
  // A merge read waits while an older entry of the same word is unwritten,
  // because a read in the cycle of that write would still see the old word.
  reg     [PTR_W-1:0] pick_idx;
  reg                 pick_valid;
  reg                 pick_blocked;
  reg     [PTR_W-1:0] scan_idx;
  reg                 found;
  integer             age;
  integer             older;

  always @* begin
    pick_idx     = rd_idx;
    pick_valid   = 1'b0;
    pick_blocked = 1'b0;
    found        = 1'b0;
    for (age = 0; age < DEPTH; age = age + 1) begin
      scan_idx = rd_idx + age[PTR_W-1:0];
      if (!found && valid_q[scan_idx] && merge_q[scan_idx] && !asked_q[scan_idx]) begin
        found      = 1'b1;
        pick_idx   = scan_idx;
        pick_valid = 1'b1;
        for (older = 0; older < DEPTH; older = older + 1) begin
          if (older < age) begin
            if (entry_addr[rd_idx+older[PTR_W-1:0]] == entry_addr[scan_idx]) begin
              pick_blocked = 1'b1;
            end
          end
        end
      end
    end
  end

  assign rreq_o  = pick_valid && !pick_blocked;
  assign raddr_o = entry_addr[pick_idx];

  // ---------------------------------------------------------------- merge on return
  // The bank of the merge read is kept one-hot, so the return select is one
  // AND-OR level.
  reg     [NK_LANE_W-1:0] ret_word;
  integer                 bank;

  always @* begin
    ret_word = {NK_LANE_W{1'b0}};
    for (bank = 0; bank < NK_VRF_BANKS; bank = bank + 1) begin
      ret_word = ret_word |
          (bank_rdata_i[bank*NK_LANE_W+:NK_LANE_W] & {NK_LANE_W{ret_bank_q[bank]}});
    end
  end

  reg     [NK_LANE_W-1:0] be_mask;
  integer                 byte_idx;

  always @* begin
    for (byte_idx = 0; byte_idx < 8; byte_idx = byte_idx + 1) begin
      be_mask[8*byte_idx+:8] = {8{entry_be[ret_idx_q][byte_idx]}};
    end
  end

  // ---------------------------------------------------------------- head write
  wire head_ready = valid_q[rd_idx] && (!merge_q[rd_idx] || (asked_q[rd_idx] && !(ret_valid_q &&
      (ret_idx_q == rd_idx))));
  wire head_skip = (entry_be[rd_idx] == 8'd0);
  wire pop = head_ready && (head_skip || wgnt_i);

  assign wreq_o  = head_ready && !head_skip;
  assign waddr_o = entry_addr[rd_idx];
  assign wdata_o = entry_data[rd_idx];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= {(PTR_W + 1) {1'b0}};
      rd_ptr_q    <= {(PTR_W + 1) {1'b0}};
      valid_q     <= {DEPTH{1'b0}};
      merge_q     <= {DEPTH{1'b0}};
      asked_q     <= {DEPTH{1'b0}};
      ret_valid_q <= 1'b0;
      ret_idx_q   <= {PTR_W{1'b0}};
      ret_bank_q  <= {NK_VRF_BANKS{1'b0}};
      done_o      <= 1'b0;
    end else begin
      done_o      <= pop;
      ret_valid_q <= rgnt_i;
      if (rgnt_i) begin
        ret_idx_q         <= pick_idx;
        ret_bank_q        <= {{(NK_VRF_BANKS - 1) {1'b0}}, 1'b1} << raddr_o[2:0];
        asked_q[pick_idx] <= 1'b1;
      end
      if (pop) begin
        rd_ptr_q        <= rd_ptr_q + 1'b1;
        valid_q[rd_idx] <= 1'b0;
      end
      if (push_i) begin
        wr_ptr_q        <= wr_ptr_q + 1'b1;
        valid_q[wr_idx] <= 1'b1;
        merge_q[wr_idx] <= (push_be_i != 8'hff) && (push_be_i != 8'h00);
        asked_q[wr_idx] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- entries
  // Each entry has clock gates for its address and its data, which replace
  // a load multiplexer on every stored bit. A returning merge read
  // overwrites the bytes that the load did not write.
  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      wire                     push_here = push_i && (wr_idx == entry);
      wire                     merge_here = ret_valid_q && (ret_idx_q == entry);
      wire                     clk_push;
      wire                     clk_data;
      reg  [NK_VRF_ADDR_W-1:0] addr_q;
      reg  [              7:0] be_q;
      reg  [    NK_LANE_W-1:0] data_q;

      nk_clk_gate u_push_gate (
          .clk_i(clk_i),
          .en_i (push_here),
          .clk_o(clk_push)
      );

      nk_clk_gate u_data_gate (
          .clk_i(clk_i),
          .en_i (push_here || merge_here),
          .clk_o(clk_data)
      );

      always @(posedge clk_push) begin
        addr_q <= push_addr_i;
        be_q   <= push_be_i;
      end

      always @(posedge clk_data) begin
        data_q <= push_here ? push_data_i : ((data_q & be_mask) | (ret_word & ~be_mask));
      end

      assign entry_addr[entry] = addr_q;
      assign entry_be[entry]   = be_q;
      assign entry_data[entry] = data_q;
    end
  endgenerate

endmodule
