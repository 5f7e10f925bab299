// ============================================================================
// nk_tb_axi_dram.sv : AXI4 DRAM slave with random timing and errors
// ============================================================================
module nk_tb_axi_dram (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [  5:0] awid_i,
    input  logic [ 39:0] awaddr_i,
    input  logic [  7:0] awlen_i,
    input  logic [  2:0] awsize_i,
    input  logic [  1:0] awburst_i,
    input  logic         awvalid_i,
    output logic         awready_o,
    input  logic [255:0] wdata_i,
    input  logic [ 31:0] wstrb_i,
    input  logic         wlast_i,
    input  logic         wvalid_i,
    output logic         wready_o,
    output logic [  5:0] bid_o,
    output logic [  1:0] bresp_o,
    output logic         bvalid_o,
    input  logic         bready_i,
    input  logic [  5:0] arid_i,
    input  logic [ 39:0] araddr_i,
    input  logic [  7:0] arlen_i,
    input  logic [  2:0] arsize_i,
    input  logic [  1:0] arburst_i,
    input  logic         arvalid_i,
    output logic         arready_o,
    output logic [  5:0] rid_o,
    output logic [255:0] rdata_o,
    output logic [  1:0] rresp_o,
    output logic         rlast_o,
    output logic         rvalid_o,
    input  logic         rready_i
);
  import nk_tb_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam logic [1:0] RESP_DECERR = 2'd3;
  localparam int BEAT_BYTES = 32;

  // ---------------------------------------------------------------- timing knobs
  int unsigned ready_percent = 70;
  int unsigned min_latency = 4;
  int unsigned max_latency = 60;
  int unsigned gap_percent = 15;
  int unsigned stall_permille = 0;
  int unsigned stall_cycles = 0;
  longint unsigned cycle = 0;
  int unsigned protocol_errors = 0;
  int unsigned max_outstanding = 0;
  longint unsigned exhausted_out_of_order = 0;
  longint unsigned stalled_until = 0;

  initial begin
    void'($value$plusargs("axi_ready_percent=%d", ready_percent));
    void'($value$plusargs("axi_min_latency=%d", min_latency));
    void'($value$plusargs("axi_max_latency=%d", max_latency));
    void'($value$plusargs("axi_gap_percent=%d", gap_percent));
    void'($value$plusargs("axi_stall_permille=%d", stall_permille));
    void'($value$plusargs("axi_stall_cycles=%d", stall_cycles));
  end

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  function automatic logic [1:0] error_resp(logic [39:0] addr);
    if (nk_dpi_is_bus_error(longint'(addr)) == 0) return RESP_OKAY;
    return addr[6] ? RESP_DECERR : RESP_SLVERR;
  endfunction

  // A two-beat read of a DECERR block gets its first beat with data and
  // OKAY, so that an error in the last beat alone is seen.
  function automatic logic [1:0] beat_resp(logic [1:0] resp, int beat, int beats);
    if (resp == RESP_DECERR && beats == 2 && beat == 0) return RESP_OKAY;
    return resp;
  endfunction

  // ---------------------------------------------------------------- bursts in flight
  typedef struct {
    logic [5:0]      id;
    logic [39:0]     addr;
    int              beats;
    int              done;
    logic [1:0]      resp;
    longint unsigned due;
    longint unsigned order;
  } burst_t;

  burst_t          write_q      [$];  // address accepted, data still coming
  burst_t          resp_q       [$];  // data complete, response due
  burst_t          read_q       [$];  // read accepted, beats to send
  longint unsigned arrivals = 0;

  // Oldest burst of the ID is eligible, so same-ID responses stay in order.
  function automatic bit oldest_of_id(ref burst_t queue[$], int index);
    for (int i = 0; i < queue.size(); i++) begin
      if (i != index && queue[i].id == queue[index].id && queue[i].order < queue[index].order)
        return 0;
    end
    return 1;
  endfunction

  function automatic int pick_due(ref burst_t queue[$]);
    int candidates[$];
    for (int i = 0; i < queue.size(); i++) begin
      if (queue[i].due <= cycle && oldest_of_id(queue, i)) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // ---------------------------------------------------------------- ID pool coverage
  // An ID is in use from its address handshake to its last response. A
  // response counts when all 64 IDs are in use and an older burst is still
  // waiting, so the pool is exhausted with responses out of order.
  logic [63:0] id_busy;
  longint unsigned id_order[64];
  longint unsigned id_issued = 0;

  function automatic bit older_waiting(logic [5:0] id);
    for (int i = 0; i < 64; i++) begin
      if (id_busy[i] && id_order[i] < id_order[id]) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy <= '0;
    end else begin
      automatic logic [63:0] busy = id_busy;
      if (bvalid_o && bready_i) begin
        if (&id_busy && older_waiting(bid_o)) exhausted_out_of_order++;
        busy[bid_o] = 1'b0;
      end
      if (rvalid_o && rready_i && rlast_o) begin
        if (&id_busy && older_waiting(rid_o)) exhausted_out_of_order++;
        busy[rid_o] = 1'b0;
      end
      if (awvalid_i && awready_o) begin
        busy[awid_i] = 1'b1;
        id_order[awid_i] = id_issued++;
      end
      if (arvalid_i && arready_o) begin
        busy[arid_i] = 1'b1;
        id_order[arid_i] = id_issued++;
      end
      id_busy <= busy;
    end
  end

  // ---------------------------------------------------------------- channels
  int read_sel;
  int resp_sel;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_o <= 1'b0;
      wready_o  <= 1'b0;
      arready_o <= 1'b0;
      bvalid_o  <= 1'b0;
      rvalid_o  <= 1'b0;
      bid_o     <= '0;
      bresp_o   <= RESP_OKAY;
      rid_o     <= '0;
      rdata_o   <= '0;
      rresp_o   <= RESP_OKAY;
      rlast_o   <= 1'b0;
      write_q.delete();
      resp_q.delete();
      read_q.delete();
      read_sel = -1;
      resp_sel = -1;
    end else begin
      automatic bit stall;
      cycle <= cycle + 1;
      if (stalled_until <= cycle && stall_permille != 0 && $urandom_range(999, 0) < stall_permille)
        stalled_until = cycle + longint'($urandom_range(stall_cycles, 1));
      stall = stalled_until > cycle;

      // write address
      if (awvalid_i && awready_o) begin
        automatic burst_t b;
        b.id    = awid_i;
        b.addr  = awaddr_i;
        b.beats = int'(awlen_i) + 1;
        b.done  = 0;
        b.resp  = error_resp(awaddr_i);
        b.due   = 0;
        b.order = arrivals++;
        if (awburst_i != 2'd1 || awsize_i != 3'd5 || awlen_i > 8'd1) protocol_errors++;
        write_q.push_back(b);
      end
      awready_o <= !stall && chance(ready_percent);

      // write data, in address order
      if (wvalid_i && wready_o) begin
        if (write_q.size() == 0) begin
          protocol_errors++;
        end else begin
          automatic int unsigned words[8];
          for (int k = 0; k < 8; k++) words[k] = wdata_i[32*k+:32];
          if (write_q[0].resp == RESP_OKAY)
            nk_dpi_dram_write(longint'(write_q[0].addr) + longint'(write_q[0].done * BEAT_BYTES),
                              words, wstrb_i);
          write_q[0].done++;
          if (wlast_i != (write_q[0].done == write_q[0].beats)) protocol_errors++;
          if (write_q[0].done == write_q[0].beats) begin
            automatic burst_t b = write_q.pop_front();
            b.due = cycle + longint'($urandom_range(max_latency, min_latency));
            resp_q.push_back(b);
          end
        end
      end
      wready_o <= !stall && write_q.size() > 0 && chance(ready_percent);

      // write response, any order across IDs
      if (bvalid_o && bready_i) begin
        resp_q.delete(resp_sel);
        resp_sel = -1;
      end
      if (!bvalid_o || bready_i) begin
        resp_sel = stall ? -1 : pick_due(resp_q);
        if (resp_sel >= 0 && !chance(gap_percent)) begin
          bvalid_o <= 1'b1;
          bid_o    <= resp_q[resp_sel].id;
          bresp_o  <= resp_q[resp_sel].resp;
        end else begin
          bvalid_o <= 1'b0;
          resp_sel = -1;
        end
      end

      // read address
      if (arvalid_i && arready_o) begin
        automatic burst_t b;
        b.id    = arid_i;
        b.addr  = araddr_i;
        b.beats = int'(arlen_i) + 1;
        b.done  = 0;
        b.resp  = error_resp(araddr_i);
        b.due   = cycle + longint'($urandom_range(max_latency, min_latency));
        b.order = arrivals++;
        if (arburst_i != 2'd1 || arsize_i != 3'd5 || arlen_i > 8'd1) protocol_errors++;
        read_q.push_back(b);
      end
      arready_o <= !stall && chance(ready_percent);

      // read data, interleaved between IDs beat by beat
      if (rvalid_o && rready_i) begin
        read_q[read_sel].done++;
        if (read_q[read_sel].done == read_q[read_sel].beats) read_q.delete(read_sel);
        read_sel = -1;
      end
      if (!rvalid_o || rready_i) begin
        read_sel = stall ? -1 : pick_due(read_q);
        if (read_sel >= 0 && !chance(gap_percent)) begin
          automatic int unsigned words[8];
          automatic logic [255:0] data;
          nk_dpi_dram_read(
              longint'(read_q[read_sel].addr) + longint'(read_q[read_sel].done * BEAT_BYTES),
              words);
          for (int k = 0; k < 8; k++) data[32*k+:32] = words[k];
          rvalid_o <= 1'b1;
          rid_o    <= read_q[read_sel].id;
          rresp_o  <= beat_resp(read_q[read_sel].resp, read_q[read_sel].done,
                                read_q[read_sel].beats);
          rdata_o  <= beat_resp(read_q[read_sel].resp, read_q[read_sel].done,
                                read_q[read_sel].beats) == RESP_OKAY ? data : 256'h0;
          rlast_o  <= read_q[read_sel].done + 1 == read_q[read_sel].beats;
        end else begin
          rvalid_o <= 1'b0;
          read_sel = -1;
        end
      end

      if (outstanding() > max_outstanding) max_outstanding = outstanding();
    end
  end

  function automatic int outstanding();
    return write_q.size() + resp_q.size() + read_q.size();
  endfunction

endmodule
