// ============================================================================
// nk_vlsu_remote.v : remote port blocks for vector loads and stores
// ============================================================================

module nk_vlsu_remote (
    clk_i,
    rst_ni,
    ld_start_i,
    ld_hold_i,
    ld_blk_lo_i,
    ld_blocks_i,
    pf_valid_i,
    pf_blk_lo_i,
    pf_blocks_i,
    gat_valid_i,
    gat_word_i,
    gat_ready_o,
    gat_data_o,
    gat_take_i,
    el_valid_i,
    el_ready_o,
    el_store_i,
    el_size_i,
    el_addr_i,
    el_mask_i,
    el_wdata_i,
    el_id_i,
    el_answer_o,
    st_valid_i,
    st_last_i,
    st_ready_o,
    st_word_i,
    st_data_i,
    st_mask_i,
    st_idle_o,
    vrreq_valid_o,
    vrreq_ready_i,
    vrreq_op_o,
    vrreq_size_o,
    vrreq_addr_o,
    vrreq_mask_o,
    vrreq_wdata_o,
    vrreq_id_o,
    vrreq_fault_i,
    vrrsp_valid_i,
    vrrsp_id_i,
    vrrsp_store_i,
    vrrsp_beat_i,
    vrrsp_last_i,
    vrrsp_data_i,
    vrrsp_err_i
);

  `include "nk_addr.vh"
  `include "nk_mem.vh"

  localparam WORD_ADDR_W = NK_PADDR_W - NK_BANK_LSB;
  localparam BLK_ADDR_W = NK_PADDR_W - NK_BLOCK_LSB;
  localparam RING = 4;
  localparam RING_W = 2;
  localparam SEQ_W = RING_W + 1;
  localparam REL_W = 5;
  localparam WIN_WORDS = 5;
  localparam BEAT_W = 128;
  localparam ST_MAX = 8;
  localparam ST_CNT_W = 4;
  localparam [NK_VLSU_ID_W-1:0] ST_ID_BASE = 4'd8;

  input wire clk_i;
  input wire rst_ni;
  input wire ld_start_i;
  input wire ld_hold_i;
  input wire [BLK_ADDR_W-1:0] ld_blk_lo_i;
  input wire [REL_W-1:0] ld_blocks_i;
  input wire pf_valid_i;
  input wire [BLK_ADDR_W-1:0] pf_blk_lo_i;
  input wire [REL_W-1:0] pf_blocks_i;
  input wire gat_valid_i;
  input wire [WORD_ADDR_W-1:0] gat_word_i;
  output reg gat_ready_o;
  output reg [WIN_WORDS*NK_WORD_W-1:0] gat_data_o;
  input wire gat_take_i;
  input wire el_valid_i;
  output wire el_ready_o;
  input wire el_store_i;
  input wire [NK_SIZE_W-1:0] el_size_i;
  input wire [NK_PADDR_W-1:0] el_addr_i;
  input wire [NK_BLOCK_BYTES-1:0] el_mask_i;
  input wire [NK_WORD_W-1:0] el_wdata_i;
  input wire [NK_VLSU_ID_W-1:0] el_id_i;
  output wire el_answer_o;
  input wire st_valid_i;
  input wire st_last_i;
  output wire st_ready_o;
  input wire [WORD_ADDR_W-1:0] st_word_i;
  input wire [WIN_WORDS*NK_WORD_W-1:0] st_data_i;
  input wire [WIN_WORDS*NK_WORD_BYTES-1:0] st_mask_i;
  output wire st_idle_o;
  output reg vrreq_valid_o;
  input wire vrreq_ready_i;
  output reg [NK_OP_W-1:0] vrreq_op_o;
  output reg [NK_SIZE_W-1:0] vrreq_size_o;
  output reg [NK_PADDR_W-1:0] vrreq_addr_o;
  output reg [NK_BLOCK_BYTES-1:0] vrreq_mask_o;
  output wire [NK_BLOCK_W-1:0] vrreq_wdata_o;
  output reg [NK_VLSU_ID_W-1:0] vrreq_id_o;
  input wire vrreq_fault_i;
  input wire vrrsp_valid_i;
  input wire [NK_VLSU_ID_W-1:0] vrrsp_id_i;
  input wire vrrsp_store_i;
  input wire [1:0] vrrsp_beat_i;
  input wire vrrsp_last_i;
  input wire [BEAT_W-1:0] vrrsp_data_i;
  input wire vrrsp_err_i;


  wire req_free = !vrreq_valid_o || vrreq_ready_i;
  wire req_take = vrreq_valid_o && vrreq_ready_i;

  // The request register holds an element request of the element engine,
  // which waits for its answer before it sends the next.
  reg  req_elem_q;
  reg  req_pend_q;
  reg  [NK_WORD_W-1:0] req_word_q;

  assign el_answer_o = req_take && req_elem_q;

  // ==========================================================================
  // Load block ring
  // ==========================================================================

  // Slots of the four-block ring are taken in a sequence that runs on from
  // one load to the next. Once the current load has sent every block read,
  // the reads of the next prepared load follow at once, so a regulated hart
  // keeps a read waiting at its NI. The next load is read ahead only while
  // no store and no element access is in execution, so it passes no older
  // write.
  wire [RING*NK_BLOCK_W-1:0] ring_data;
  reg [RING-1:0] ring_rdy_q;
  reg [SEQ_W-1:0] iss_seq_q;
  reg [SEQ_W-1:0] free_seq_q;

  // current load, whose groups are gathered
  reg [BLK_ADDR_W-1:0] blk_lo_q;
  reg [REL_W-1:0] blocks_q;
  reg [RING_W-1:0] base_slot_q;
  reg [REL_W-1:0] iss_rel_q;
  reg [REL_W-1:0] free_rel_q;

  // next load, read ahead
  reg next_valid_q;
  reg [BLK_ADDR_W-1:0] next_lo_q;
  reg [REL_W-1:0] next_blocks_q;
  reg [SEQ_W-1:0] next_seq_q;
  reg [REL_W-1:0] next_iss_q;

  wire [SEQ_W-1:0] in_ring = iss_seq_q - free_seq_q;
  wire cur_more = iss_rel_q < blocks_q;
  wire next_more = next_valid_q && (next_iss_q < next_blocks_q);
  wire blk_want = (cur_more || next_more) && (in_ring < RING) && !ld_start_i;
  wire [BLK_ADDR_W-1:0] blk_addr = cur_more ? blk_lo_q + {{(BLK_ADDR_W - REL_W) {1'b0}}, iss_rel_q}
                                            : next_lo_q + {{(BLK_ADDR_W - REL_W) {1'b0}}, next_iss_q};
  wire [RING_W-1:0] blk_slot = iss_seq_q[RING_W-1:0];
  wire next_take = pf_valid_i && !next_valid_q && !cur_more && !ld_start_i;

  // Block reads use identifiers 0 to 3 and the element loads of strided and
  // indexed accesses 4 to 7.
  wire ring_rsp = vrrsp_valid_i && !vrrsp_store_i
               && (vrrsp_id_i[NK_VLSU_ID_W-1:RING_W] == {(NK_VLSU_ID_W - RING_W) {1'b0}});

  // gather window for one group
  wire [BLK_ADDR_W-1:0] gat_blk = gat_word_i[WORD_ADDR_W-1:NK_BANK_W];
  wire gat_below = gat_blk < blk_lo_q;
  wire [REL_W-1:0] gat_rel0 = gat_blk[REL_W-1:0] - blk_lo_q[REL_W-1:0];
  wire [REL_W-1:0] gat_rel1 = gat_rel0 + 1'b1;
  wire gat_cross = gat_word_i[NK_BANK_W-1] == 1'b1;
  wire need0 = !gat_below && (gat_rel0 < blocks_q);
  wire need1 = gat_cross && (gat_below || (gat_rel1 < blocks_q));
  wire [RING_W-1:0] slot0 = base_slot_q + gat_rel0[RING_W-1:0];
  wire [RING_W-1:0] slot1 = base_slot_q + gat_rel1[RING_W-1:0];
  wire have0 = ring_rdy_q[slot0] && (gat_rel0 < iss_rel_q);
  wire have1 = ring_rdy_q[slot1] && (gat_rel1 < iss_rel_q);
  // Bank b of the window comes from the first block when b is at or above
  // the window's first bank, otherwise from the second, so each bank selects
  // one slot and the banks are then rotated into window order.
  wire [NK_BANK_W-1:0] gat_first = gat_word_i[NK_BANK_W-1:0];
  reg [RING_W-1:0] bank_slot;
  reg [NK_BLOCK_W-1:0] gat_banks;
  reg [NK_BANK_W-1:0] gat_bank;

  always @(*) begin : gather_window
    integer b;
    integer k;

    gat_ready_o = gat_valid_i && (!need0 || have0) && (!need1 || have1);
    for (b = 0; b < NK_BLOCK_W / NK_WORD_W; b = b + 1) begin
      bank_slot = (b >= gat_first) ? slot0 : slot1;
      case (bank_slot)
        2'd0:    gat_banks[b*NK_WORD_W+:NK_WORD_W] = ring_data[(0*NK_BLOCK_W+b*NK_WORD_W)+:NK_WORD_W];
        2'd1:    gat_banks[b*NK_WORD_W+:NK_WORD_W] = ring_data[(1*NK_BLOCK_W+b*NK_WORD_W)+:NK_WORD_W];
        2'd2:    gat_banks[b*NK_WORD_W+:NK_WORD_W] = ring_data[(2*NK_BLOCK_W+b*NK_WORD_W)+:NK_WORD_W];
        default: gat_banks[b*NK_WORD_W+:NK_WORD_W] = ring_data[(3*NK_BLOCK_W+b*NK_WORD_W)+:NK_WORD_W];
      endcase
    end
    for (k = 0; k < WIN_WORDS; k = k + 1) begin
      gat_bank = gat_first + k[NK_BANK_W-1:0];
      case (gat_bank)
        3'd0:    gat_data_o[k*NK_WORD_W+:NK_WORD_W] = gat_banks[0*NK_WORD_W+:NK_WORD_W];
        3'd1:    gat_data_o[k*NK_WORD_W+:NK_WORD_W] = gat_banks[1*NK_WORD_W+:NK_WORD_W];
        3'd2:    gat_data_o[k*NK_WORD_W+:NK_WORD_W] = gat_banks[2*NK_WORD_W+:NK_WORD_W];
        3'd3:    gat_data_o[k*NK_WORD_W+:NK_WORD_W] = gat_banks[3*NK_WORD_W+:NK_WORD_W];
        3'd4:    gat_data_o[k*NK_WORD_W+:NK_WORD_W] = gat_banks[4*NK_WORD_W+:NK_WORD_W];
        3'd5:    gat_data_o[k*NK_WORD_W+:NK_WORD_W] = gat_banks[5*NK_WORD_W+:NK_WORD_W];
        3'd6:    gat_data_o[k*NK_WORD_W+:NK_WORD_W] = gat_banks[6*NK_WORD_W+:NK_WORD_W];
        default: gat_data_o[k*NK_WORD_W+:NK_WORD_W] = gat_banks[7*NK_WORD_W+:NK_WORD_W];
      endcase
    end
  end

  // Blocks below the next group's first block are no longer needed.
  wire [BLK_ADDR_W-1:0] next_blk = gat_blk + {{(BLK_ADDR_W - 1) {1'b0}}, gat_word_i[NK_BANK_W-1]};
  wire release_one = gat_take_i && (next_blk >= blk_lo_q)
                  && ((next_blk - blk_lo_q) > {{(BLK_ADDR_W - REL_W) {1'b0}}, free_rel_q});

  // ==========================================================================
  // Store block writes
  // ==========================================================================

  // A group window touches one block, or two when it starts in the upper
  // half of a block. Windows are gathered into one pending block, which is
  // written when a window reaches past it or the access ends, so an aligned
  // access sends each block once with all its bytes. The window stays at the
  // input until it has been taken in, in one to three cycles.
  localparam [1:0] PH_LOW = 2'd0;
  localparam [1:0] PH_HIGH = 2'd1;
  localparam [1:0] PH_FLUSH = 2'd2;

  reg [1:0] st_phase_q;
  reg pend_valid_q;
  reg [BLK_ADDR_W-1:0] pend_blk_q;
  reg [NK_BLOCK_W-1:0] pend_data_q;
  reg [NK_BLOCK_BYTES-1:0] pend_mask_q;
  reg [ST_CNT_W-1:0] st_out_q;
  reg [2:0] st_id_q;

  wire [BLK_ADDR_W-1:0] st_blk = st_word_i[WORD_ADDR_W-1:NK_BANK_W];
  wire [BLK_ADDR_W-1:0] st_blk_next = st_blk + 1'b1;
  reg [2*NK_BLOCK_W-1:0] st_image;
  reg [2*NK_BLOCK_BYTES-1:0] st_block_mask;

  always @(*) begin : store_image
    integer k;

    st_image      = {(2 * NK_BLOCK_W) {1'b0}};
    st_block_mask = {(2 * NK_BLOCK_BYTES) {1'b0}};
    for (k = 0; k < 8; k = k + 1) begin
      if (st_word_i[NK_BANK_W-1:0] == k[NK_BANK_W-1:0]) begin
        st_image[k*NK_WORD_W+:WIN_WORDS*NK_WORD_W]          = st_data_i;
        st_block_mask[k*NK_WORD_BYTES+:WIN_WORDS*NK_WORD_BYTES] = st_mask_i;
      end
    end
  end
  wire [NK_BLOCK_BYTES-1:0] st_lo_mask = st_block_mask[NK_BLOCK_BYTES-1:0];
  wire [NK_BLOCK_BYTES-1:0] st_hi_mask = st_block_mask[2*NK_BLOCK_BYTES-1:NK_BLOCK_BYTES];
  wire st_lo_any = |st_lo_mask;
  wire st_hi_any = |st_hi_mask;
  wire st_room = st_out_q < (ST_MAX - 1);
  // A blocked write gets no acknowledgment.
  wire st_ack = vrrsp_valid_i && vrrsp_store_i;
  wire st_blocked = req_take && vrreq_fault_i && (vrreq_op_o == NK_OP_WRITE);

  // What the window still needs this cycle: the pending block sent first
  // when the window's lower part belongs to another block, its lower part
  // merged, the completed lower block sent and the upper part taken, and at
  // the end of the access the pending block sent.
  // A sent block stays in the pending register, which is the request's
  // data, until the port takes it.
  wire pend_locked = req_pend_q && vrreq_valid_o;
  wire st_other = pend_valid_q && (pend_blk_q != st_blk);
  wire st_want = st_valid_i && pend_valid_q
              && (((st_phase_q == PH_LOW) && st_lo_any && st_other)
                  || (st_phase_q == PH_HIGH) || (st_phase_q == PH_FLUSH));
  wire st_send = st_want && st_room && req_free;
  wire st_merge = st_valid_i && (st_phase_q == PH_LOW) && st_lo_any && !st_other && !pend_locked;
  wire st_low_done = st_valid_i && (st_phase_q == PH_LOW) && !(st_lo_any && (st_other || pend_locked));
  wire st_take_high = st_valid_i && (st_phase_q == PH_HIGH) && !pend_valid_q && !pend_locked;
  wire st_done = (st_low_done && !st_hi_any && !st_last_i)
              || (st_take_high && !st_last_i)
              || (st_valid_i && (st_phase_q == PH_FLUSH) && (!pend_valid_q || st_send));

  assign st_ready_o = st_done;
  assign st_idle_o  = !pend_valid_q && (st_out_q == {ST_CNT_W{1'b0}});

  // Element requests of strided accesses go ahead of block reads and behind
  // block writes; an element store takes a store identifier like a block.
  wire el_send = el_valid_i && req_free && !st_want && (!el_store_i || st_room);
  wire blk_send = blk_want && !ld_hold_i && !st_want && req_free && !el_valid_i;

  assign el_ready_o = el_send;

  // ==========================================================================
  // Request register and state
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrreq_valid_o <= 1'b0;
      vrreq_op_o    <= NK_OP_READ;
      vrreq_size_o  <= NK_SZ_64;
      vrreq_addr_o  <= {NK_PADDR_W{1'b0}};
      vrreq_mask_o  <= {NK_BLOCK_BYTES{1'b0}};
      vrreq_id_o    <= {NK_VLSU_ID_W{1'b0}};
      req_elem_q    <= 1'b0;
      req_pend_q    <= 1'b0;
      blk_lo_q      <= {BLK_ADDR_W{1'b0}};
      blocks_q      <= {REL_W{1'b0}};
      base_slot_q   <= {RING_W{1'b0}};
      iss_rel_q     <= {REL_W{1'b0}};
      free_rel_q    <= {REL_W{1'b0}};
      iss_seq_q     <= {SEQ_W{1'b0}};
      free_seq_q    <= {SEQ_W{1'b0}};
      next_valid_q  <= 1'b0;
      next_lo_q     <= {BLK_ADDR_W{1'b0}};
      next_blocks_q <= {REL_W{1'b0}};
      next_seq_q    <= {SEQ_W{1'b0}};
      next_iss_q    <= {REL_W{1'b0}};
      ring_rdy_q    <= {RING{1'b0}};
      st_phase_q    <= PH_LOW;
      pend_valid_q  <= 1'b0;
      pend_blk_q    <= {BLK_ADDR_W{1'b0}};
      pend_mask_q   <= {NK_BLOCK_BYTES{1'b0}};
      st_out_q      <= {ST_CNT_W{1'b0}};
      st_id_q       <= 3'd0;
    end else begin
      if (req_take) begin
        vrreq_valid_o <= 1'b0;
      end
      if (el_send || st_send || (blk_send && !ld_start_i)) begin
        req_elem_q <= el_send;
        req_pend_q <= st_send;
      end

      // load blocks
      if (ld_start_i && next_valid_q) begin
        blk_lo_q     <= next_lo_q;
        blocks_q     <= next_blocks_q;
        base_slot_q  <= next_seq_q[RING_W-1:0];
        iss_rel_q    <= next_iss_q;
        free_rel_q   <= {REL_W{1'b0}};
        free_seq_q   <= next_seq_q;
        next_valid_q <= 1'b0;
      end else if (ld_start_i) begin
        blk_lo_q <= ld_blk_lo_i;
        blocks_q <= ld_blocks_i;
        base_slot_q <= iss_seq_q[RING_W-1:0];
        iss_rel_q <= {REL_W{1'b0}};
        free_rel_q <= {REL_W{1'b0}};
        free_seq_q <= iss_seq_q;
      end else begin
        if (next_take) begin
          next_valid_q  <= 1'b1;
          next_lo_q     <= pf_blk_lo_i;
          next_blocks_q <= pf_blocks_i;
          next_seq_q    <= iss_seq_q;
          next_iss_q    <= {REL_W{1'b0}};
        end
        if (blk_send && !st_send) begin
          vrreq_valid_o <= 1'b1;
          vrreq_op_o <= NK_OP_READ;
          vrreq_size_o <= NK_SZ_64;
          vrreq_addr_o <= {blk_addr, {NK_BLOCK_LSB{1'b0}}};
          vrreq_mask_o <= {NK_BLOCK_BYTES{1'b1}};
          vrreq_id_o <= {{(NK_VLSU_ID_W - RING_W) {1'b0}}, blk_slot};
          ring_rdy_q[blk_slot] <= 1'b0;
          iss_seq_q <= iss_seq_q + 1'b1;
          if (cur_more) begin
            iss_rel_q <= iss_rel_q + 1'b1;
          end else begin
            next_iss_q <= next_iss_q + 1'b1;
          end
        end
        if (release_one) begin
          free_rel_q <= free_rel_q + 1'b1;
          free_seq_q <= free_seq_q + 1'b1;
        end
      end
      if (ring_rsp && vrrsp_last_i) begin
        ring_rdy_q[vrrsp_id_i[RING_W-1:0]] <= 1'b1;
      end

      // store blocks
      if (el_send) begin
        vrreq_valid_o <= 1'b1;
        vrreq_op_o    <= el_store_i ? NK_OP_WRITE : NK_OP_READ;
        vrreq_size_o  <= el_size_i;
        vrreq_addr_o  <= el_addr_i;
        vrreq_mask_o  <= el_mask_i;
        vrreq_id_o    <= el_store_i ? (ST_ID_BASE | {1'b0, st_id_q}) : el_id_i;
        if (el_store_i) begin
          st_id_q <= st_id_q + 1'b1;
        end
      end
      if (st_send) begin
        vrreq_valid_o <= 1'b1;
        vrreq_op_o    <= NK_OP_WRITE;
        vrreq_size_o  <= NK_SZ_64;
        vrreq_addr_o  <= {pend_blk_q, {NK_BLOCK_LSB{1'b0}}};
        vrreq_mask_o  <= pend_mask_q;
        vrreq_id_o    <= ST_ID_BASE | {1'b0, st_id_q};
        st_id_q       <= st_id_q + 1'b1;
        pend_valid_q  <= 1'b0;
      end
      if (st_merge) begin
        pend_valid_q <= 1'b1;
        pend_blk_q   <= st_blk;
        pend_mask_q  <= (pend_valid_q ? pend_mask_q : {NK_BLOCK_BYTES{1'b0}}) | st_lo_mask;
      end
      if (st_take_high && st_hi_any) begin
        pend_valid_q <= 1'b1;
        pend_blk_q   <= st_blk_next;
        pend_mask_q  <= st_hi_mask;
      end
      if (st_done) begin
        st_phase_q <= PH_LOW;
      end else if (st_low_done) begin
        st_phase_q <= st_hi_any ? PH_HIGH : PH_FLUSH;
      end else if (st_take_high) begin
        st_phase_q <= PH_FLUSH;
      end
      st_out_q <= st_out_q + {{(ST_CNT_W - 1) {1'b0}}, st_send || (el_send && el_store_i)}
                           - {{(ST_CNT_W - 1) {1'b0}}, st_ack} - {{(ST_CNT_W - 1) {1'b0}}, st_blocked};
    end
  end

  // ==========================================================================
  // Data arrays
  // ==========================================================================

  // Every array loads through a clock gate of its own, so no stored bit
  // needs a hold multiplexer.
  wire clk_pend;
  wire pend_load = st_merge || (st_take_high && st_hi_any);

  nk_clk_gate u_pend_gate (
      .clk_i(clk_i),
      .en_i (pend_load),
      .clk_o(clk_pend)
  );

  // Bytes of different groups in one block do not overlap, and a window
  // is zero outside its group, so a merge is an OR.
  always @(posedge clk_pend) begin
    if (st_merge) begin
      pend_data_q <= (pend_valid_q ? pend_data_q : {NK_BLOCK_W{1'b0}}) | st_image[NK_BLOCK_W-1:0];
    end else begin
      pend_data_q <= st_image[2*NK_BLOCK_W-1:NK_BLOCK_W];
    end
  end

  always @(posedge clk_i) begin
    if (el_send) begin
      req_word_q <= el_wdata_i;
    end
  end

  assign vrreq_wdata_o = req_pend_q ? pend_data_q
                       : req_elem_q ? {(NK_BLOCK_W / NK_WORD_W) {req_word_q}} : {NK_BLOCK_W{1'b0}};

  // ring, one gate per slot and beat
  genvar slot;
  genvar beat;
  generate
    for (slot = 0; slot < RING; slot = slot + 1) begin : g_ring_slot
      for (beat = 0; beat < NK_BLOCK_W / BEAT_W; beat = beat + 1) begin : g_ring_beat
        localparam [RING_W-1:0] SLOT_ID = slot;
        localparam [1:0] BEAT_ID = beat;
        wire clk_beat;
        reg [BEAT_W-1:0] beat_q;

        nk_clk_gate u_gate (
            .clk_i(clk_i),
            .en_i (ring_rsp && (vrrsp_id_i[RING_W-1:0] == SLOT_ID) && (vrrsp_beat_i == BEAT_ID)),
            .clk_o(clk_beat)
        );

        always @(posedge clk_beat) begin
          beat_q <= vrrsp_err_i ? {BEAT_W{1'b0}} : vrrsp_data_i;
        end

        assign ring_data[(slot*NK_BLOCK_W+beat*BEAT_W)+:BEAT_W] = beat_q;
      end
    end
  endgenerate

endmodule
