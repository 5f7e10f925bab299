// ============================================================================
// nk_vseq_score.v : vector register word scoreboard
// ============================================================================

module nk_vseq_score (
    clk_i,
    rst_ni,
    valid_i,
    alloc_i,
    alloc_slot_i,
    alloc_v0_i,
    alloc_hide_i,
    alloc_dst_lo_i,
    alloc_dst_hi_i,
    alloc_src1_lo_i,
    alloc_src1_hi_i,
    alloc_src2_lo_i,
    alloc_src2_hi_i,
    done_i,
    done_slot_i,
    done_write_en_i,
    done_written_i,
    done_read1_i,
    done_read2_i,
    done_last_i,
    mem_prog_i,
    mem_query_i,
    mem_store_i,
    mem_vm_i,
    mem_vreg_i,
    mem_words_i,
    port_slot_i,
    older_pair_o,
    read_block_o,
    write_block_o,
    mem_avail_o
);

  `include "nk_vec.vh"

  localparam SLOTS = NK_VS_SLOTS;
  localparam SL_W = NK_VS_SLOT_W;
  localparam WORDS = NK_VS_WORDS;
  localparam PTR_W = NK_VS_PTR_W;
  localparam GROUPS_W = NK_VS_GROUPS_W;
  localparam PORTS = 3;
  localparam MEM_SLOT = 6;
  localparam WINDOW = 16;
  localparam XL_PORT = 2;
  localparam XL_SLOT = 2 * XL_PORT;

  input wire clk_i;
  input wire rst_ni;
  input wire [SLOTS-1:0] valid_i;
  input wire alloc_i;
  input wire [SL_W-1:0] alloc_slot_i;
  input wire alloc_v0_i;
  input wire [SLOTS-1:0] alloc_hide_i;
  input wire [PTR_W-1:0] alloc_dst_lo_i;
  input wire [PTR_W-1:0] alloc_dst_hi_i;
  input wire [PTR_W-1:0] alloc_src1_lo_i;
  input wire [PTR_W-1:0] alloc_src1_hi_i;
  input wire [PTR_W-1:0] alloc_src2_lo_i;
  input wire [PTR_W-1:0] alloc_src2_hi_i;
  input wire [PORTS-1:0] done_i;
  input wire [PORTS*SL_W-1:0] done_slot_i;
  input wire [PORTS-1:0] done_write_en_i;
  input wire [PORTS*PTR_W-1:0] done_written_i;
  input wire [PORTS*PTR_W-1:0] done_read1_i;
  input wire [PORTS*PTR_W-1:0] done_read2_i;
  input wire [PORTS-1:0] done_last_i;
  input wire [2*PTR_W-1:0] mem_prog_i;
  input wire mem_query_i;
  input wire [1:0] mem_store_i;
  input wire [1:0] mem_vm_i;
  input wire [2*5-1:0] mem_vreg_i;
  input wire [2*GROUPS_W-1:0] mem_words_i;
  input wire [PORTS*SL_W-1:0] port_slot_i;
  output wire [SLOTS-1:0] older_pair_o;
  output reg [PORTS*WORDS-1:0] read_block_o;
  output reg [PORTS*WORDS-1:0] write_block_o;
  output reg [2*GROUPS_W-1:0] mem_avail_o;

  // words from lo up to hi, hi exclusive
  function automatic [WORDS-1:0] word_range;
    input [PTR_W-1:0] lo;
    input [PTR_W-1:0] hi;
    integer w;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        word_range[w] = (w >= lo) && (w < hi);
      end
    end
  endfunction

  // registers of a word set whose words come in aligned pairs, and back
  function automatic [NK_VREGS-1:0] even_words;
    input [WORDS-1:0] words;
    integer r;
    begin
      for (r = 0; r < NK_VREGS; r = r + 1) begin
        even_words[r] = words[2*r];
      end
    end
  endfunction

  function automatic [WORDS-1:0] index_words;
    input [NK_VREGS-1:0] regs;
    integer r;
    begin
      for (r = 0; r < NK_VREGS; r = r + 1) begin
        index_words[2*r]   = regs[r];
        index_words[2*r+1] = regs[r];
      end
    end
  endfunction

  function automatic [WORDS-1:0] words_below;
    input [PTR_W-1:0] limit;
    integer w;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        words_below[w] = w < limit;
      end
    end
  endfunction

  // ==========================================================================
  // Age order
  // ==========================================================================

  // older_q[s] marks the slots allocated before slot s and still valid then.
  // A narrowing leaves out its deferred reshuffle, which it meets through
  // the issue gates instead.
  reg [SLOTS-1:0] older_q[0:SLOTS-1];

  genvar pair;
  generate
    for (pair = 0; pair < SLOTS / 2; pair = pair + 1) begin : g_pair
      assign older_pair_o[2*pair]   = older_q[2*pair][2*pair+1];
      assign older_pair_o[2*pair+1] = older_q[2*pair+1][2*pair];
    end
  endgenerate

  // ==========================================================================
  // Pending words
  // ==========================================================================

  // Each slot keeps the words it has still to write and to read. A word
  // leaves a set once the done of the micro-operation that covers it
  // arrives, or the load/store unit reports its group. Bits only clear
  // while a slot is valid, so any older view of the sets is safe. A slot
  // hears only its own unit's port, and the two reduction slots also hear
  // the cross-lane port, whose final step completes them.
  reg [WORDS-1:0] write_pend_q[0:SLOTS-1];
  reg [WORDS-1:0] src1_pend_q[0:SLOTS-1];
  reg [NK_VREGS-1:0] index_pend_q[0:1];
  reg [WORDS-1:0] src2_pend_q[0:SLOTS-1];
  reg [SLOTS-1:0] v0_pend_q;

  reg [WORDS-1:0] written_below[0:PORTS-1];
  reg [WORDS-1:0] read1_below[0:PORTS-1];
  reg [WORDS-1:0] read2_below[0:PORTS-1];
  reg [WORDS-1:0] keep_write[0:SLOTS-1];
  reg [WORDS-1:0] keep_src1[0:SLOTS-1];
  reg [WORDS-1:0] keep_src2[0:SLOTS-1];
  reg [SLOTS-1:0] v0_clear;
  wire [WORDS-1:0] alloc_src1 = word_range(alloc_src1_lo_i, alloc_src1_hi_i);
  reg own_done;
  reg tail_done;

  always @(*) begin : pending_clears
    integer s;
    integer p;

    for (p = 0; p < PORTS; p = p + 1) begin
      written_below[p] = words_below(done_written_i[p*PTR_W+:PTR_W]);
      read1_below[p]   = words_below(done_read1_i[p*PTR_W+:PTR_W]);
      read2_below[p]   = words_below(done_read2_i[p*PTR_W+:PTR_W]);
    end
    for (s = 0; s < MEM_SLOT; s = s + 1) begin
      p = s / 2;
      own_done = done_i[p] && (done_slot_i[p*SL_W+:SL_W] == s[SL_W-1:0]);
      tail_done = (s < 2) && done_i[XL_PORT] && (done_slot_i[XL_PORT*SL_W+:SL_W] == s[SL_W-1:0]);
      keep_write[s] = {WORDS{1'b1}};
      keep_src1[s] = {WORDS{1'b1}};
      keep_src2[s] = {WORDS{1'b1}};
      v0_clear[s] = tail_done || (own_done && done_last_i[p]);
      if (own_done) begin
        if (done_write_en_i[p]) begin
          keep_write[s] = ~written_below[p];
        end
        keep_src1[s] = ~read1_below[p];
        keep_src2[s] = ~read2_below[p];
      end
      if (tail_done) begin
        keep_write[s] = {WORDS{1'b0}};
        keep_src1[s]  = {WORDS{1'b0}};
        keep_src2[s]  = {WORDS{1'b0}};
      end
    end
    for (p = 0; p < 2; p = p + 1) begin
      keep_write[MEM_SLOT+p] = {WORDS{1'b1}};
      keep_src1[MEM_SLOT+p]  = {WORDS{1'b1}};
      keep_src2[MEM_SLOT+p]  = {WORDS{1'b1}};
      v0_clear[MEM_SLOT+p]   = 1'b0;
      if (mem_store_i[p]) begin
        keep_src2[MEM_SLOT+p] = ~words_below(mem_prog_i[p*PTR_W+:PTR_W]);
      end else begin
        keep_write[MEM_SLOT+p] = ~words_below(mem_prog_i[p*PTR_W+:PTR_W]);
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin : pending_state
    integer s;

    if (!rst_ni) begin
      index_pend_q[0] <= {NK_VREGS{1'b0}};
      index_pend_q[1] <= {NK_VREGS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        older_q[s]      <= {SLOTS{1'b0}};
        write_pend_q[s] <= {WORDS{1'b0}};
        src1_pend_q[s]  <= {WORDS{1'b0}};
        src2_pend_q[s]  <= {WORDS{1'b0}};
      end
      v0_pend_q <= {SLOTS{1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        write_pend_q[s] <= write_pend_q[s] & keep_write[s];
        src1_pend_q[s]  <= src1_pend_q[s] & keep_src1[s];
        src2_pend_q[s]  <= src2_pend_q[s] & keep_src2[s];
        if (v0_clear[s]) begin
          v0_pend_q[s] <= 1'b0;
        end
        if (alloc_i) begin
          older_q[s][alloc_slot_i] <= 1'b0;
        end
      end
      if (alloc_i) begin
        older_q[alloc_slot_i]      <= valid_i & ~alloc_hide_i;
        write_pend_q[alloc_slot_i] <= word_range(alloc_dst_lo_i, alloc_dst_hi_i);
        // A memory slot reads no vs1. Its source 1 is the index register
        // group of an indexed access, held whole in registers until the
        // slot completes.
        if (alloc_slot_i < MEM_SLOT) begin
          src1_pend_q[alloc_slot_i] <= alloc_src1;
        end else begin
          index_pend_q[alloc_slot_i[0]] <= even_words(alloc_src1);
        end
        src2_pend_q[alloc_slot_i] <= word_range(alloc_src2_lo_i, alloc_src2_hi_i);
        v0_pend_q[alloc_slot_i]   <= alloc_v0_i;
      end
    end
  end

  // ==========================================================================
  // Blocked words
  // ==========================================================================

  // A slot may not read a word that an older slot has still to write, and
  // may not write one that an older slot has still to read or write. Each
  // port asks for one slot a cycle: the slot whose next micro-operation it
  // checks.
  reg [WORDS-1:0] read_pend[0:SLOTS-1];

  // The cross-lane slots keep no vs1 set, because no cross-lane operation
  // reads vs1. A slide reads vs2 words as both of its sources, a reshuffle
  // its own register, and vmv.x.s, vcpop.m and vfirst.m hold a function code
  // in that field.
  always @(*) begin : read_sets
    integer i;

    for (i = 0; i < SLOTS; i = i + 1) begin
      if (i < XL_SLOT) begin
        read_pend[i] = src1_pend_q[i] | src2_pend_q[i];
      end else if (i < MEM_SLOT) begin
        read_pend[i] = src2_pend_q[i];
      end else begin
        read_pend[i] = index_words(index_pend_q[i-MEM_SLOT]) | src2_pend_q[i];
      end
      if (v0_pend_q[i]) begin
        read_pend[i][1:0] = 2'b11;
      end
    end
  end

  reg [SLOTS-1:0] ask_older;
  reg [WORDS-1:0] older_writes;
  reg [WORDS-1:0] older_reads;

  always @(*) begin : port_blocked
    integer p;
    integer i;

    for (p = 0; p < PORTS; p = p + 1) begin
      ask_older    = older_q[port_slot_i[p*SL_W+:SL_W]] & valid_i;
      older_writes = {WORDS{1'b0}};
      older_reads  = {WORDS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (ask_older[i]) begin
          older_writes = older_writes | write_pend_q[i];
          older_reads  = older_reads | read_pend[i];
        end
      end
      read_block_o[p*WORDS+:WORDS]  = older_writes;
      write_block_o[p*WORDS+:WORDS] = older_writes | older_reads;
    end
  end

  // ==========================================================================
  // Groups a memory slot may move
  // ==========================================================================

  // nk_vlsu generates one memory instruction at a time, so only the slot it
  // generates next is asked for; the other slot is given nothing. The window
  // starts at the slot's register group, and the first blocked word in it,
  // or its length, is how far nk_vlsu may go. The index register of an
  // indexed access, held as its source 1 words until it completes, must be
  // written in full before any group moves.
  wire [SL_W-1:0] mem_slot = MEM_SLOT[SL_W-1:0] + {2'b00, mem_query_i};
  wire mem_store = mem_store_i[mem_query_i];
  wire [4:0] mem_vreg = mem_vreg_i[mem_query_i*5+:5];
  wire [GROUPS_W-1:0] mem_words = mem_words_i[mem_query_i*GROUPS_W+:GROUPS_W];
  wire [SLOTS-1:0] mem_older = older_q[mem_slot] & valid_i;

  reg [WORDS-1:0] mem_writes;
  reg [WORDS-1:0] mem_reads;
  reg [WORDS-1:0] mem_blocked;
  reg [WINDOW-1:0] mem_window;
  reg [GROUPS_W-1:0] mem_first;

  always @(*) begin : memory_avail
    integer i;
    integer w;

    mem_writes = {WORDS{1'b0}};
    mem_reads  = {WORDS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (mem_older[i]) begin
        mem_writes = mem_writes | write_pend_q[i];
        mem_reads  = mem_reads | read_pend[i];
      end
    end
    mem_blocked = mem_store ? mem_writes : (mem_writes | mem_reads);
    // The group of 2^n registers starts on a multiple of 2^n, so window word
    // w takes its upper index bits from vd and its lower ones from w.
    for (w = 0; w < WINDOW; w = w + 1) begin
      if (w >= 8) begin
        mem_window[w] = mem_blocked[{mem_vreg[4:3], w[3:0]}];
      end else if (w >= 4) begin
        mem_window[w] = mem_blocked[{mem_vreg[4:2], w[2:0]}];
      end else if (w >= 2) begin
        mem_window[w] = mem_blocked[{mem_vreg[4:1], w[1:0]}];
      end else begin
        mem_window[w] = mem_blocked[{mem_vreg, w[0]}];
      end
    end
    mem_first = mem_words;
    for (w = WINDOW - 1; w >= 0; w = w - 1) begin
      if (mem_window[w] && (w < mem_words)) begin
        mem_first = w[GROUPS_W-1:0];
      end
    end
    if (!mem_vm_i[mem_query_i] && (mem_writes[1:0] != 2'b00)) begin
      mem_first = {GROUPS_W{1'b0}};
    end
    if ((mem_writes & index_words(index_pend_q[mem_query_i])) != {WORDS{1'b0}}) begin
      mem_first = {GROUPS_W{1'b0}};
    end
    mem_avail_o = {(2 * GROUPS_W) {1'b0}};
    mem_avail_o[mem_query_i*GROUPS_W+:GROUPS_W] = mem_first;
  end

endmodule
