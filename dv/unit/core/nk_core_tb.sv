// ============================================================================
// nk_core_tb.sv : core harness with tile port, nk_part and nk_vseq models
// ============================================================================

module nk_core_tb;

  // ---------------------------------------------------------------- address map
  localparam logic [39:0] CTRL_BASE = 40'h00_0200_0000;
  localparam logic [39:0] CTRL_END = 40'h00_0201_0000;
  localparam logic [39:0] SMEM_BASE = 40'h00_1000_0000;
  localparam logic [39:0] SMEM_END = 40'h00_1020_0000;
  localparam logic [39:0] DRAM_BASE = 40'h00_8000_0000;
  localparam logic [39:0] BUSERR = 40'hF0_0000_0000;
  localparam int TILE_LOG = 17;

  // ---------------------------------------------------------------- control region offsets
  localparam logic [15:0] R_MSIP = 16'h0000;
  localparam logic [15:0] R_MTIMECMP = 16'h4000;
  localparam logic [15:0] R_MTIME = 16'hBFF8;
  // Harness-only registers: machine external interrupt level and a barrier
  // event pulse, so that programs can raise both without nk_part.
  localparam logic [15:0] R_TB_MEIP = 16'hF000;
  localparam logic [15:0] R_TB_EVENT = 16'hF008;
  // Count of scalar loads sent while a vector store was pending, read-only
  localparam logic [15:0] R_TB_PASSED = 16'hF010;

  localparam logic [3:0] OP_READ = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd2;
  localparam logic [3:0] OP_LR = 4'd3;
  localparam logic [3:0] OP_SC = 4'd4;
  localparam logic [3:0] OP_SWAP = 4'd5;
  localparam logic [3:0] OP_ADD = 4'd6;
  localparam logic [3:0] OP_XOR = 4'd7;
  localparam logic [3:0] OP_AND = 4'd8;
  localparam logic [3:0] OP_OR = 4'd9;
  localparam logic [3:0] OP_MIN = 4'd10;
  localparam logic [3:0] OP_MAX = 4'd11;
  localparam logic [3:0] OP_MINU = 4'd12;

  // ---------------------------------------------------------------- run options
  int unsigned            seed;
  int unsigned            hart;
  int unsigned            max_cycles;
  int unsigned            ready_pct;
  int unsigned            remote_max;
  bit                     hold_on;
  bit                     verbose;
  int unsigned            reset_at;
  bit                     inval_on;
  int unsigned            resets = 0;
  logic            [39:0] boot;
  logic            [39:0] tohost;
  string                  hex;
  string                  name;

  // ---------------------------------------------------------------- clock and reset
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  longint unsigned        now = 0;

  always #1 clk = ~clk;
  always @(posedge clk) now <= now + 1;

  // ---------------------------------------------------------------- DUT nets
  logic mtip, msip, meip, barrier_evt;
  logic fetch_en, hold, icache_inv, held;
  logic dreq_valid, dreq_ready, dreq_fault, dreq_check;
  logic [ 3:0] dreq_op;
  logic [ 2:0] dreq_size;
  logic [39:0] dreq_addr;
  logic [63:0] dreq_wdata;
  logic [ 1:0] dreq_id;
  logic drsp_valid, drsp_store, drsp_err;
  logic dgrant;
  logic [ 1:0] dgrant_id;
  logic [ 1:0] drsp_id;
  logic [63:0] drsp_data;
  logic ireq_valid, ireq_ready, ireq_fault;
  logic [39:0] ireq_addr;
  logic irsp_valid, irsp_err;
  logic [  1:0] irsp_beat;
  logic [127:0] irsp_data;
  logic vd_valid, vd_ready, vd_illegal;
  logic [31:0] vd_insn;
  logic [63:0] vd_rs1, vd_rs2, vd_vl;
  logic vc_valid, vc_ready;
  logic [11:0] vc_addr;
  logic [ 1:0] vc_op;
  logic [63:0] vc_operand, vc_rdata;
  logic vr_valid, vr_ready;
  logic [ 4:0] vr_rd;
  logic [63:0] vr_data;
  logic vm_chk_valid, vm_chk_fault;
  logic [  3:0] vm_chk_cause;
  logic [ 63:0] vm_chk_tval;
  logic [ 63:0] pmp_cfg;
  logic [303:0] pmp_addr;
  logic         priv_u;
  logic vm_ld_pending, vm_st_pending, core_st_pending;
  logic [39:0] vm_ld_lo, vm_ld_hi, vm_st_lo, vm_st_hi;
  logic trc_valid, trc_trap, trc_intr, trc_rd_we, trc_rd_late, trc_late_valid;
  logic [63:0] trc_pc, trc_cause, trc_tval, trc_rd_data, trc_late_data;
  logic [31:0] trc_insn;
  logic [4:0] trc_rd, trc_late_rd;
  logic [39:0] trc_mem_addr;

  nk_core u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .hart_id_i        (hart[3:0]),
      .mtip_i           (mtip),
      .msip_i           (msip),
      .meip_i           (meip),
      .barrier_evt_i    (barrier_evt),
      .boot_addr_i      (boot),
      .fetch_en_i       (fetch_en),
      .hold_i           (hold),
      .icache_inv_i     (icache_inv),
      .held_o           (held),
      .dreq_valid_o     (dreq_valid),
      .dreq_ready_i     (dreq_ready),
      .dreq_op_o        (dreq_op),
      .dreq_size_o      (dreq_size),
      .dreq_addr_o      (dreq_addr),
      .dreq_wdata_o     (dreq_wdata),
      .dreq_id_o        (dreq_id),
      .dreq_check_o     (dreq_check),
      .dreq_fault_i     (dreq_fault),
      .drsp_valid_i     (drsp_valid),
      .drsp_store_i     (drsp_store),
      .drsp_id_i        (drsp_id),
      .drsp_data_i      (drsp_data),
      .drsp_err_i       (drsp_err),
      .dgrant_i         (dgrant),
      .dgrant_id_i      (dgrant_id),
      .ireq_valid_o     (ireq_valid),
      .ireq_ready_i     (ireq_ready),
      .ireq_addr_o      (ireq_addr),
      .ireq_fault_i     (ireq_fault),
      .irsp_valid_i     (irsp_valid),
      .irsp_beat_i      (irsp_beat),
      .irsp_data_i      (irsp_data),
      .irsp_err_i       (irsp_err),
      .vd_valid_o       (vd_valid),
      .vd_insn_o        (vd_insn),
      .vd_rs1_o         (vd_rs1),
      .vd_rs2_o         (vd_rs2),
      .vd_ready_i       (vd_ready),
      .vd_illegal_i     (vd_illegal),
      .vd_vl_i          (vd_vl),
      .vc_valid_o       (vc_valid),
      .vc_addr_o        (vc_addr),
      .vc_op_o          (vc_op),
      .vc_operand_o     (vc_operand),
      .vc_ready_i       (vc_ready),
      .vc_rdata_i       (vc_rdata),
      .vr_valid_i       (vr_valid),
      .vr_ready_o       (vr_ready),
      .vr_rd_i          (vr_rd),
      .vr_data_i        (vr_data),
      .vm_chk_valid_i   (vm_chk_valid),
      .vm_chk_fault_i   (vm_chk_fault),
      .vm_chk_cause_i   (vm_chk_cause),
      .vm_chk_tval_i    (vm_chk_tval),
      .pmp_cfg_o        (pmp_cfg),
      .pmp_addr_o       (pmp_addr),
      .priv_u_o         (priv_u),
      .vm_ld_pending_i  (vm_ld_pending),
      .vm_st_pending_i  (vm_st_pending),
      .vm_ld_lo_i       (vm_ld_lo),
      .vm_ld_hi_i       (vm_ld_hi),
      .vm_st_lo_i       (vm_st_lo),
      .vm_st_hi_i       (vm_st_hi),
      .core_st_pending_o(core_st_pending),
      .trc_valid_o      (trc_valid),
      .trc_pc_o         (trc_pc),
      .trc_insn_o       (trc_insn),
      .trc_trap_o       (trc_trap),
      .trc_intr_o       (trc_intr),
      .trc_cause_o      (trc_cause),
      .trc_tval_o       (trc_tval),
      .trc_rd_we_o      (trc_rd_we),
      .trc_rd_o         (trc_rd),
      .trc_rd_data_o    (trc_rd_data),
      .trc_rd_late_o    (trc_rd_late),
      .trc_mem_addr_o   (trc_mem_addr),
      .trc_late_valid_o (trc_late_valid),
      .trc_late_rd_o    (trc_late_rd),
      .trc_late_data_o  (trc_late_data)
  );

  // ---------------------------------------------------------------- results
  int unsigned passed = 0;
  int unsigned failed = 0;

  task automatic fail(input string what);
    failed++;
    $display("[%0d] %s: FAIL %s", now, name, what);
  endtask

  // ---------------------------------------------------------------- memory
  bit [63:0] mem[bit [36:0]];

  function automatic logic [39:0] own_base();
    return SMEM_BASE + (40'(hart) << TILE_LOG);
  endfunction

  function automatic bit is_local(input logic [39:0] a);
    return a >= own_base() && a < own_base() + (40'd1 << TILE_LOG);
  endfunction

  // The tile-port model grants a local load in the cycle after its
  // handshake, the earliest that the tile port allows, and answers it two
  // cycles after the grant.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dgrant    <= 1'b0;
      dgrant_id <= 2'd0;
    end else begin
      dgrant    <= dreq_valid && dreq_ready && !dreq_fault && !dreq_check && dreq_op == OP_READ &&
          is_local(dreq_addr);
      dgrant_id <= dreq_id;
    end
  end

  function automatic bit in_smem(input logic [39:0] a);
    return a >= SMEM_BASE && a < SMEM_END;
  endfunction

  function automatic bit in_ctrl(input logic [39:0] a);
    return a >= CTRL_BASE && a < CTRL_END;
  endfunction

  function automatic bit is_hole(input logic [39:0] a);
    return !(in_ctrl(a) || in_smem(a) || a >= DRAM_BASE);
  endfunction

  task automatic load_hex(input string path);
    int fd;
    logic [63:0] a;
    logic [63:0] d;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fscanf(
        fd, "%h %h", a, d
    ) == 2) begin
      mem[a[36:0]] = d;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------- control region (nk_part model)
  logic [63:0] mtime;
  logic [63:0] mtimecmp;
  logic        msip_q;
  logic        meip_q;
  logic        event_q;
  logic        event_req;
  logic [63:0] loads_passed;

  assign mtip        = (mtime >= mtimecmp);
  assign msip        = msip_q;
  assign meip        = meip_q;
  assign barrier_evt = event_q;

  function automatic logic [63:0] ctrl_read(input logic [39:0] a);
    logic [15:0] off = a[15:0];
    if (off[15:3] == R_MTIME[15:3]) return mtime;
    if (off[15:3] == (R_MTIMECMP[15:3] + 13'(hart))) return mtimecmp;
    if (off[15:2] == (R_MSIP[15:2] + 14'(hart))) return {63'd0, msip_q} << (8 * off[2:0]);
    if (off[15:3] == R_TB_MEIP[15:3]) return {63'd0, meip_q};
    if (off[15:3] == R_TB_PASSED[15:3]) return loads_passed;
    return 64'd0;
  endfunction

  // ---------------------------------------------------------------- byte-lane helpers
  function automatic logic [63:0] lane_mask(input logic [39:0] a, input logic [2:0] size);
    logic [63:0] ones = (size == 3) ? '1 : ((64'd1 << (8 << size)) - 1);
    return ones << (8 * a[2:0]);
  endfunction

  // ---------------------------------------------------------------- data port model
  typedef struct {
    longint unsigned due;
    bit              store;
    logic [1:0]      id;
    logic [63:0]     data;
    bit              err;
    bit              is_loc;
    bit              atomic;
  } rsp_t;

  rsp_t        rsp_q        [$];
  int          older_open;
  bit          resv_valid;
  logic [36:0] resv_word;
  logic        tohost_seen;
  logic [63:0] tohost_value;

  function automatic bit dfault(input logic [3:0] op, input logic [39:0] a);
    if (is_hole(a)) return 1;
    if (op != OP_READ && op != OP_WRITE && !in_smem(a)) return 1;
    return 0;
  endfunction

  assign dreq_fault = dfault(dreq_op, dreq_addr);

  function automatic logic [63:0] amo_apply(input logic [3:0] op, input logic [63:0] old_v,
                                            input logic [63:0] src, input logic [2:0] size,
                                            input logic [2:0] off);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    a = old_v >> (8 * off);
    b = src >> (8 * off);
    if (size == 2) begin
      a = {{32{a[31]}}, a[31:0]};
      b = {{32{b[31]}}, b[31:0]};
    end
    case (op)
      OP_SWAP: r = b;
      OP_ADD:  r = a + b;
      OP_XOR:  r = a ^ b;
      OP_AND:  r = a & b;
      OP_OR:   r = a | b;
      OP_MIN:  r = ($signed(a) < $signed(b)) ? a : b;
      OP_MAX:  r = ($signed(a) > $signed(b)) ? a : b;
      OP_MINU: r = (size == 2) ? ((a[31:0] < b[31:0]) ? a : b) : ((a < b) ? a : b);
      default: r = (size == 2) ? ((a[31:0] > b[31:0]) ? a : b) : ((a > b) ? a : b);
    endcase
    return r << (8 * off);
  endfunction

  task automatic perform(input logic [3:0] op, input logic [2:0] size, input logic [39:0] a,
                         input logic [63:0] wdata, input logic [1:0] id);
    rsp_t        r;
    logic [63:0] m;
    logic [63:0] old_v;
    logic [36:0] w;
    w        = a[39:3];
    m        = lane_mask(a, size);
    r.store  = (op == OP_WRITE);
    r.id     = id;
    r.err    = (a >= BUSERR);
    r.atomic = (op != OP_READ && op != OP_WRITE);
    r.is_loc = is_local(a);
    r.due    = r.is_loc ? now + 3 : now + 3 + $urandom_range(remote_max);
    old_v    = in_ctrl(a) ? ctrl_read(a) : mem.exists(w) ? mem[w] : 64'd0;
    r.data   = r.err ? 64'd0 : (old_v & m);
    if (!r.err) begin
      if (op == OP_WRITE) begin
        if (in_ctrl(a)) begin
          if (a[15:3] == (R_MTIMECMP[15:3] + 13'(hart))) mtimecmp = (mtimecmp & ~m) | (wdata & m);
          if (a[15:2] == (R_MSIP[15:2] + 14'(hart))) msip_q = wdata[8*a[2:0]];
          if (a[15:3] == R_TB_MEIP[15:3]) meip_q = wdata[0];
          if (a[15:3] == R_TB_EVENT[15:3]) event_req = 1'b1;
        end else begin
          mem[w] = (old_v & ~m) | (wdata & m);
          if (resv_valid && resv_word == w) resv_valid = 0;
          if (a == tohost) begin
            tohost_seen  = 1'b1;
            tohost_value = wdata;
          end
        end
      end else if (op == OP_LR) begin
        resv_valid = 1;
        resv_word  = w;
      end else if (op == OP_SC) begin
        r.data = {63'd0, !(resv_valid && resv_word == w)};
        if (resv_valid && resv_word == w) begin
          mem[w] = (old_v & ~m) | (wdata & m);
        end
        resv_valid = 0;
      end else if (op != OP_READ) begin
        mem[w] = (old_v & ~m) | (amo_apply(op, old_v, wdata, size, a[2:0]) & m);
        if (resv_valid && resv_word == w) resv_valid = 0;
      end
    end
    rsp_q.push_back(r);
  endtask

  // ---------------------------------------------------------------- refill port model
  typedef struct {
    longint unsigned due;
    logic [1:0]      beat;
    logic [127:0]    data;
    bit              err;
  } beat_t;

  beat_t beat_q[$];

  assign ireq_fault = is_hole(ireq_addr) || in_ctrl(ireq_addr);

  task automatic refill(input logic [39:0] a);
    beat_t           b;
    longint unsigned t;
    bit              loc;
    loc = is_local(a);
    t   = loc ? now + 2 : now + 3 + $urandom_range(remote_max);
    for (int k = 0; k < 4; k++) begin
      b.due  = t;
      b.beat = 2'(k);
      b.err  = (a >= BUSERR);
      b.data = b.err ? '0 : {mem[a[39:3]+37'(2*k+1)], mem[a[39:3]+37'(2*k)]};
      beat_q.push_back(b);
      t = loc ? t + 1 : t + 1 + $urandom_range(3);
    end
  endtask

  // ---------------------------------------------------------------- vector unit model
  logic [63:0] v_vl, v_vtype, v_vstart, v_vxrm, v_vxsat;
  logic [63:0] v_elem0     [32];
  int          chk_wait    [ $];
  logic [63:0] chk_addr    [ $];
  bit          chk_store   [ $];
  int          vr_wait;
  logic [ 4:0] vr_pend_rd  [ $];
  logic [63:0] vr_pend_data[ $];
  int          vm_busy;

  localparam logic [6:0] OPC_OP_V = 7'b1010111;
  localparam logic [6:0] OPC_VL = 7'b0000111;
  localparam logic [6:0] OPC_VS = 7'b0100111;

  function automatic logic [63:0] vlmax(input logic [63:0] vtype);
    int sew = 8 << vtype[5:3];
    int lmul = 1 << vtype[2:0];
    if (vtype[2]) return 64'd0;
    return 64'(512 * lmul / sew);
  endfunction

  function automatic bit v_illegal(input logic [31:0] insn);
    // vrgather.vv is outside the subset
    return insn[6:0] == OPC_OP_V && insn[14:12] == 3'b000 && insn[31:26] == 6'b001100;
  endfunction

  task automatic v_dispatch(input logic [31:0] insn, input logic [63:0] rs1, input logic [63:0] rs2,
                            output logic [63:0] vl_out);
    logic [63:0] avl;
    logic [63:0] vt;
    vl_out = 64'd0;
    if (insn[6:0] == OPC_OP_V && insn[14:12] == 3'b111) begin
      vt = (insn[31:30] == 2'b11) ? 64'(insn[29:20]) : insn[31] ? rs2 : 64'(insn[30:20]);
      avl = (insn[31:30] == 2'b11) ? 64'(insn[19:15]) :
            (insn[19:15] == 5'd0) ? ((insn[11:7] == 5'd0) ? v_vl : '1) : rs1;
      v_vtype = vt;
      v_vl = (avl < vlmax(vt)) ? avl : vlmax(vt);
      vl_out = v_vl;
    end else if (insn[6:0] == OPC_OP_V && insn[14:12] == 3'b110 && insn[31:26] == 6'b010000) begin
      v_elem0[insn[11:7]] = rs1;
    end else if (insn[6:0] == OPC_OP_V && insn[14:12] == 3'b010 && insn[31:26] == 6'b010000) begin
      vr_pend_rd.push_back(insn[11:7]);
      vr_pend_data.push_back(v_elem0[insn[24:20]]);
    end else if (insn[6:0] == OPC_VL || insn[6:0] == OPC_VS) begin
      chk_wait.push_back(1 + $urandom_range(6));
      chk_addr.push_back(rs1);
      chk_store.push_back(insn[6:0] == OPC_VS);
    end
  endtask

  // ---------------------------------------------------------------- vector CSR model
  function automatic logic [63:0] vcsr_read(input logic [11:0] a);
    case (a)
      12'h008: return v_vstart;
      12'h009: return v_vxsat;
      12'h00A: return v_vxrm;
      12'h00F: return (v_vxrm << 1) | v_vxsat;
      12'hC20: return v_vl;
      12'hC21: return v_vtype;
      default: return 64'd0;
    endcase
  endfunction

  task automatic vcsr_write(input logic [11:0] a, input logic [63:0] v);
    case (a)
      12'h008: v_vstart = v & 64'h1ff;
      12'h009: v_vxsat = v & 64'h1;
      12'h00A: v_vxrm = v & 64'h3;
      12'h00F: begin
        v_vxsat = v & 64'h1;
        v_vxrm  = (v >> 1) & 64'h3;
      end
      default: ;
    endcase
  endtask

  // ---------------------------------------------------------------- partition hold model
  int              hold_timer;
  int              hold_phase;
  int              held_wait;

  // ---------------------------------------------------------------- trace bookkeeping
  bit              late_pend   [32];
  longint unsigned retired = 0;
  longint unsigned traps = 0;

  // ---------------------------------------------------------------- cycle model
  always @(posedge clk) begin
    if (!rst_n) begin
      dreq_ready    <= 1'b0;
      drsp_valid    <= 1'b0;
      ireq_ready    <= 1'b0;
      irsp_valid    <= 1'b0;
      vd_ready      <= 1'b0;
      vc_ready      <= 1'b0;
      vr_valid      <= 1'b0;
      vm_chk_valid  <= 1'b0;
      vm_ld_pending <= 1'b0;
      vm_st_pending <= 1'b0;
      hold          <= 1'b0;
      icache_inv    <= 1'b0;
      // The models share the core's reset: nothing in flight survives it.
      rsp_q.delete();
      beat_q.delete();
      chk_wait.delete();
      chk_addr.delete();
      chk_store.delete();
      vr_pend_rd.delete();
      vr_pend_data.delete();
      resv_valid = 0;
      vm_busy    <= 0;
      hold_phase <= 0;
      hold_timer <= 200;
      mtime      <= 0;
      mtimecmp = '1;
      msip_q   = 0;
      meip_q   = 0;
      loads_passed = 0;
      foreach (late_pend[k]) late_pend[k] = 1'b0;
    end else begin
      mtime <= mtime + 64'd1;

      // Accesses answered or not before this cycle's handshake, for the
      // FENCE check below: a younger access may be sent in the FENCE's cycle.
      older_open = rsp_q.size();

      // data port, with the scalar and vector ordering rules
      if (dreq_valid && dreq_ready && !dreq_fault && dreq_check) begin
        if (dreq_op != OP_SC) fail($sformatf("check-only request at %h is not an SC", dreq_addr));
      end else if (dreq_valid && dreq_ready && !dreq_fault) begin
        logic [39:0] last;
        last = dreq_addr + (40'd1 << dreq_size) - 40'd1;
        foreach (rsp_q[k]) begin
          if (rsp_q[k].atomic)
            fail($sformatf("request at %h sent behind an unanswered AMO", dreq_addr));
        end
        if (dreq_op != OP_READ && dreq_op != OP_WRITE && rsp_q.size() != 0) begin
          fail($sformatf(
               "AMO at %h sent with %0d older accesses unanswered", dreq_addr, rsp_q.size()));
        end
        if (dreq_op != OP_READ && (vm_ld_pending || vm_st_pending)) begin
          fail($sformatf("store or AMO at %h sent while a vector access is pending", dreq_addr));
        end
        if (dreq_op == OP_READ &&
            ((vm_st_pending && dreq_addr <= vm_st_hi && last >= vm_st_lo) ||
             (vm_ld_pending && dreq_addr <= vm_ld_hi && last >= vm_ld_lo))) begin
          fail($sformatf("load at %h sent across a pending vector access", dreq_addr));
        end
        if (dreq_op == OP_READ && vm_st_pending) loads_passed = loads_passed + 1;
        perform(dreq_op, dreq_size, dreq_addr, dreq_wdata, dreq_id);
      end
      dreq_ready <= ($urandom_range(99) < ready_pct);
      event_q    <= event_req;
      event_req = 1'b0;

      drsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        for (int k = 0; k < rsp_q.size(); k++) begin
          if (rsp_q[k].is_loc && rsp_q[k].due == now + 1) pick = k;
        end
        if (pick < 0) begin
          for (int k = 0; k < rsp_q.size(); k++) begin
            if (!rsp_q[k].is_loc && rsp_q[k].due <= now + 1 && (pick < 0 || $urandom_range(
                    1
                ) == 0)) begin
              pick = k;
            end
          end
        end
        if (pick >= 0) begin
          drsp_valid <= 1'b1;
          drsp_store <= rsp_q[pick].store;
          drsp_id    <= rsp_q[pick].id;
          drsp_data  <= rsp_q[pick].data;
          drsp_err   <= rsp_q[pick].err;
          rsp_q.delete(pick);
        end
      end

      // refill port
      if (ireq_valid && ireq_ready && !ireq_fault) begin
        refill(ireq_addr);
      end
      ireq_ready <= ($urandom_range(99) < ready_pct);
      irsp_valid <= 1'b0;
      if (beat_q.size() > 0 && beat_q[0].due <= now + 1) begin
        irsp_valid <= 1'b1;
        irsp_beat  <= beat_q[0].beat;
        irsp_data  <= beat_q[0].data;
        irsp_err   <= beat_q[0].err;
        void'(beat_q.pop_front());
      end

      // vector dispatch
      if (vd_valid && vd_ready) begin
        if (!v_illegal(vd_insn)) begin
          logic [63:0] vl_new;
          v_dispatch(vd_insn, vd_rs1, vd_rs2, vl_new);
        end
      end
      vd_ready <= ($urandom_range(99) < ready_pct);

      // vector CSRs
      if (vc_valid && vc_ready) begin
        case (vc_op)
          2'd1: vcsr_write(vc_addr, vc_operand);
          2'd2: vcsr_write(vc_addr, vcsr_read(vc_addr) | vc_operand);
          2'd3: vcsr_write(vc_addr, vcsr_read(vc_addr) & ~vc_operand);
          default: ;
        endcase
      end
      vc_ready <= ($urandom_range(99) < ready_pct);

      // scalar results
      if (vr_valid && vr_ready) begin
        vr_valid <= 1'b0;
        vr_wait  <= $urandom_range(4);
      end else if (!vr_valid && vr_pend_rd.size() > 0) begin
        if (vr_wait == 0) begin
          vr_valid <= 1'b1;
          vr_rd    <= vr_pend_rd.pop_front();
          vr_data  <= vr_pend_data.pop_front();
        end else begin
          vr_wait <= vr_wait - 1;
        end
      end

      // An accepted vector access does not start while a scalar store of
      // the core is unacknowledged, so it stays pending meanwhile.
      if (vm_busy > 0) begin
        if (!core_st_pending) vm_busy <= vm_busy - 1;
      end else begin
        vm_ld_pending <= 1'b0;
        vm_st_pending <= 1'b0;
      end

      // vector memory checks and pending flags
      vm_chk_valid <= 1'b0;
      if (chk_wait.size() > 0) begin
        if (chk_wait[0] == 0) begin
          logic [63:0] ca;
          bit          st;
          bit          bad;
          ca  = chk_addr.pop_front();
          st  = chk_store.pop_front();
          bad = is_hole(ca[39:0]) || ca >= 64'(BUSERR);
          void'(chk_wait.pop_front());
          vm_chk_valid <= 1'b1;
          vm_chk_fault <= bad;
          vm_chk_cause <= st ? 4'd7 : 4'd5;
          vm_chk_tval  <= ca;
          if (!bad) begin
            vm_busy       <= (st ? 16 : 4) + $urandom_range(20);
            vm_ld_pending <= !st;
            vm_st_pending <= st;
            vm_ld_lo      <= ca[39:0];
            vm_ld_hi      <= ca[39:0] + 40'd63;
            vm_st_lo      <= ca[39:0];
            vm_st_hi      <= ca[39:0] + 40'd63;
          end
        end else begin
          chk_wait[0]--;
        end
      end

      // partition hold, in the order nk_part uses for a commit
      icache_inv <= inval_on && ($urandom_range(199) == 0);
      if (hold_on) begin
        case (hold_phase)
          0:
          if (hold_timer == 0) begin
            hold       <= 1'b1;
            hold_phase <= 1;
            held_wait  <= 0;
          end else begin
            hold_timer <= hold_timer - 1;
          end
          1: begin
            held_wait <= held_wait + 1;
            if (held) begin
              hold_phase <= 2;
              hold_timer <= 4;
            end else if (held_wait > 2000) begin
              fail("held never rose under hold");
              hold_phase <= 2;
            end
          end
          2:
          if (hold_timer == 0) begin
            icache_inv <= 1'b1;
            hold_phase <= 3;
          end else begin
            hold_timer <= hold_timer - 1;
          end
          default: begin
            hold       <= 1'b0;
            hold_phase <= 0;
            hold_timer <= 100 + $urandom_range(400);
          end
        endcase
      end

      // trace bookkeeping
      if (verbose) begin
        if (dreq_valid && dreq_ready)
          $display(
              "[%0d] dreq op=%0d a=%h id=%0d f=%0d", now, dreq_op, dreq_addr, dreq_id, dreq_fault
          );
        if (drsp_valid)
          $display("[%0d] drsp st=%0d id=%0d d=%h", now, drsp_store, drsp_id, drsp_data);
        if (trc_valid)
          $display(
              "[%0d] ret pc=%h insn=%h trap=%0d cause=%h we=%0d x%0d=%h late=%0d",
              now,
              trc_pc,
              trc_insn,
              trc_trap,
              trc_cause,
              trc_rd_we,
              trc_rd,
              trc_rd_data,
              trc_rd_late
          );
        if (trc_late_valid) $display("[%0d] late x%0d=%h", now, trc_late_rd, trc_late_data);
      end
      if (trc_valid) begin
        // FENCE and FENCE.I retire only with every access of the core answered
        if (!trc_trap && trc_insn[6:0] == 7'b0001111 && trc_insn[14:13] == 2'b00 && older_open != 0) begin
          fail($sformatf("FENCE at %h retired with %0d accesses unanswered", trc_pc, older_open));
        end
        if (!trc_trap && trc_insn[6:0] == 7'b0001111 && trc_insn[14:12] == 3'b000 &&
            (vm_ld_pending || vm_st_pending)) begin
          fail($sformatf("FENCE at %h retired while a vector access is pending", trc_pc));
        end
        if (trc_trap) traps++;
        else retired++;
        if (trc_rd_late) late_pend[trc_rd] = 1'b1;
      end
      if (trc_late_valid) begin
        if (!late_pend[trc_late_rd])
          fail($sformatf("late write of x%0d with none pending", trc_late_rd));
        late_pend[trc_late_rd] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- vector results
  always_comb begin
    vd_illegal = v_illegal(vd_insn);
    vd_vl      = '0;
    if (vd_insn[6:0] == OPC_OP_V && vd_insn[14:12] == 3'b111) begin
      logic [63:0] avl;
      logic [63:0] vt;
      vt    = (vd_insn[31:30] == 2'b11) ? 64'(vd_insn[29:20]) : vd_insn[31] ? vd_rs2 : 64'(vd_insn[30:20]);
      avl   = (vd_insn[31:30] == 2'b11) ? 64'(vd_insn[19:15]) :
              (vd_insn[19:15] == 5'd0) ? ((vd_insn[11:7] == 5'd0) ? v_vl : '1) : vd_rs1;
      vd_vl = (avl < vlmax(vt)) ? avl : vlmax(vt);
    end
    vc_rdata = vcsr_read(vc_addr);
  end

  // ---------------------------------------------------------------- run
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("hart=%d", hart)) hart = 0;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("remote=%d", remote_max)) remote_max = 30;
    if (!$value$plusargs("boot=%h", boot)) boot = SMEM_BASE;
    if (!$value$plusargs("tohost=%h", tohost)) tohost = DRAM_BASE;
    if (!$value$plusargs("hex=%s", hex)) $fatal(1, "no +hex given");
    if (!$value$plusargs("name=%s", name)) name = hex;
    hold_on  = $test$plusargs("hold");
    inval_on = $test$plusargs("inval");
    verbose  = $test$plusargs("verbose");
    void'($urandom(seed));

    load_hex(hex);
    mtime       = 0;
    mtimecmp    = '1;
    msip_q      = 0;
    meip_q      = 0;
    event_q     = 0;
    event_req   = 0;
    loads_passed = 0;
    resv_valid  = 0;
    tohost_seen = 0;
    fetch_en    = 0;
    hold_timer  = 200;
    hold_phase  = 0;
    v_vl        = 0;
    v_vtype     = 64'h8000_0000_0000_0000;
    v_vstart    = 0;
    v_vxrm      = 0;
    v_vxsat     = 0;
    vr_wait     = 0;
    vm_busy     = 0;
    foreach (v_elem0[k]) v_elem0[k] = 64'(k);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    fetch_en <= 1'b1;

    // A second reset in mid-program; fetch stays enabled, so the core
    // fetches in the first cycle after the release and reruns the program.
    if ($value$plusargs("reset_at=%d", reset_at)) begin
      while (now < reset_at) @(posedge clk);
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      resets++;
    end

    while (!tohost_seen && now < max_cycles) @(posedge clk);

    if (!tohost_seen) begin
      fail($sformatf("watchdog at %0d cycles", now));
    end else if (tohost_value == 64'd1) begin
      passed++;
    end else begin
      fail($sformatf("program reported code %0d", tohost_value >> 1));
    end
    foreach (late_pend[k]) begin
      if (late_pend[k] && rsp_q.size() == 0 && vr_pend_rd.size() == 0 && !vr_valid) begin
        fail($sformatf("x%0d never written after its late retire", k));
      end
    end
    $display("%s: %0d cycles, %0d retired, %0d traps, %0d mid-run resets", name, now, retired,
             traps, resets);
    $display("%s: %0d passed, %0d failed", name, passed, failed);
    $finish;
  end

endmodule
