// ============================================================================
// nk_lhm_ref_pkg.sv : reference model of the lane health monitor
// ============================================================================

package nk_lhm_ref_pkg;

  localparam int TILES = 16;
  localparam int SLOTS = 5;
  localparam int LANES = TILES * SLOTS;
  localparam int REPO_WORDS = 512;
  localparam int TABLE = 256;

  // temp_req_o, where a visit is first seen, rises three cycles after the
  // scan starts the visit, so a visit seen up to three cycles after TEST_EN
  // cleared was started while it was set.
  localparam int START_LAG = 3;

  // Test bus and answer codes
  localparam int CMD_WORD = 0;
  localparam int CMD_ARM = 1;
  localparam int CMD_ABORT = 2;
  localparam int RES_PASS = 0;
  localparam int RES_FAIL = 1;
  localparam int RES_ABORTED = 2;

  // Map decisions
  localparam int DEC_NONE = 0;
  localparam int DEC_FENCE = 1;
  localparam int DEC_WORN = 2;
  localparam int DEC_UNUSABLE = 3;

  typedef struct {
    longint unsigned ts;
    int              tile;
    int              slot;
    bit              fail;
    int              pidx;
    int              step;
    bit              retest;
    bit              untested;
    int              temp;
    int              drop;
  } entry_t;

  typedef struct {
    bit copy;
    int from;
    int to;
    int map;
  } map_req_t;

  function automatic int lane_of(int tile, int slot);
    return tile * SLOTS + slot;
  endfunction

  function automatic int clamp(int value, int low, int high);
    int raised = (value < low) ? low : value;
    return (raised > high) ? high : raised;
  endfunction

  // Word 1 of a history entry, packed as Section 13.10 lays it out
  function automatic longint unsigned pack_word1(entry_t e);
    longint unsigned w = 0;
    w[3:0]   = 4'(e.tile);
    w[6:4]   = 3'(e.slot);
    w[7]     = e.fail;
    w[15:8]  = 8'(e.pidx);
    w[19:16] = 4'(e.step);
    w[20]    = e.retest;
    w[21]    = e.untested;
    w[31:24] = 8'(e.temp);
    w[47:32] = 16'(e.drop);
    return w;
  endfunction

  class lhm_ref;

    // ---------------------------------------------------------------- registers
    int                     tick_cycles                        = 'h400;
    int                     ivl_min                            = 4;
    int                     ivl_max                            = 16;
    int                     dep_min                            = 0;
    int                     dep_max                            = 3;
    int                     clean_rounds                       = 4;
    int                     steps            [         4]      = '{0, 0, 0, 0};
    int                     steps_len                          = 1;
    bit              [15:0] tile_en                            = 16'hffff;
    int                     pat_count                          = 0;
    bit                     test_en                            = 0;
    int                     step_idx                           = 0;
    int                     ut_visits                          = 4;
    bit                     ut_bits          [     LANES];
    bit                     ut_ie                              = 0;
    int                     ut_irqs                            = 0;
    bit                     repo_ok                            = 0;
    int                     repo_bad_index                     = 0;
    bit                     repo_refused                       = 0;
    // ---------------------------------------------------------------- pending retest
    bit                     pend_valid                         = 0;
    int                     pend_lane                          = 0;
    int                     pend_pidx                          = 0;

    // ---------------------------------------------------------------- repository
    longint unsigned        repo             [REPO_WORDS];
    int                     pat_addr         [         $];

    // ---------------------------------------------------------------- lane records
    int                     rec_k            [     LANES];
    int                     rec_d            [     LANES];
    int                     rec_clean        [     LANES];
    int                     rec_pidx         [     LANES];
    int                     rec_skip         [     LANES];
    longint                 last_end         [     LANES];
    bit                     last_known       [     LANES];

    // ---------------------------------------------------------------- lane maps
    int                     map              [     TILES] [4];
    bit              [ 4:0] fenced           [     TILES];
    bit              [ 4:0] unusable         [     TILES];
    bit              [ 4:0] worn             [     TILES];

    // ---------------------------------------------------------------- time and scan
    int                     off_cycles                         = START_LAG + 1;
    longint                 ecyc                               = 0;
    int                     prev_lane                          = LANES - 1;
    longint                 prev_end                           = 0;
    int                     slack                              = 8;

    // ---------------------------------------------------------------- visit
    bit                     in_visit                           = 0;
    bit                     lane_known                         = 0;
    int                     v_lane;
    int                     v_tile;
    int                     v_slot;
    int                     v_step;
    int                     v_count;
    int                     v_done;
    int                     v_k;
    int                     v_d;
    bit                     v_retest;
    bit                     v_retest_visit;
    bit                     v_report;
    bit                     v_pend;
    bit                     v_fail_seen;
    bit                     v_skip;
    int                     v_temp;
    longint                 v_start;
    int                     exp_words        [         $];
    longint unsigned        exp_data         [         $];
    bit                     armed                              = 0;

    // ---------------------------------------------------------------- history
    entry_t                 expected         [         $];
    int                     stored                             = 0;
    int                     acked                              = 0;
    int                     since_drop                         = 0;
    longint                 drops                              = 0;
    int                     skips                              = 0;
    int                     visits                             = 0;
    int                     halvings                           = 0;
    int                     doublings                          = 0;
    int                     fails_unconfirmed                  = 0;
    int                     retests_pending                    = 0;
    int                     retest_visits                      = 0;
    int                     untested_reports                   = 0;
    bit                     drain_blocked                      = 0;

    // ---------------------------------------------------------------- map decisions
    map_req_t               exp_map          [         $];
    int                     exp_irq          [         $];

    string                  errors           [         $];
    int                     compares                           = 0;

    function new();
      reset();
    endfunction

    function void err(string msg);
      errors.push_back(msg);
    endfunction

    // Every control state returns to its reset value; the repository stays.
    function void reset();
      tick_cycles = 'h400;
      ivl_min = 4;
      ivl_max = 16;
      dep_min = 0;
      dep_max = 3;
      clean_rounds = 4;
      steps = '{0, 0, 0, 0};
      steps_len = 1;
      tile_en = 16'hffff;
      pat_count = 0;
      test_en = 0;
      off_cycles = START_LAG + 1;
      step_idx = 0;
      ut_visits = 4;
      ut_ie = 0;
      repo_ok = 0;
      pend_valid = 0;
      ecyc = 0;
      prev_lane = LANES - 1;
      prev_end = 0;
      in_visit = 0;
      lane_known = 0;
      armed = 0;
      stored = 0;
      acked = 0;
      since_drop = 0;
      drops = 0;
      skips = 0;
      visits = 0;
      expected.delete();
      exp_map.delete();
      exp_irq.delete();
      exp_words.delete();
      exp_data.delete();
      for (int l = 0; l < LANES; l++) begin
        rec_k[l] = 16;
        rec_d[l] = 0;
        rec_clean[l] = 0;
        rec_pidx[l] = 0;
        rec_skip[l] = 0;
        ut_bits[l] = 0;
        last_end[l] = 0;
        last_known[l] = 1;
      end
      for (int t = 0; t < TILES; t++) begin
        for (int l = 0; l < 4; l++) map[t][l] = l;
        fenced[t] = 0;
        unusable[t] = 0;
        worn[t] = 0;
      end
    endfunction

    // ---------------------------------------------------------------- register mirror
    function void set_interval(int low, int high);
      ivl_min = low;
      ivl_max = high;
    endfunction

    function void set_depth(int low, int high);
      dep_min = low;
      dep_max = high;
    endfunction

    function void set_steps(int list[$]);
      steps_len = list.size();
      for (int s = 0; s < 4; s++) steps[s] = (s < list.size()) ? list[s] : 0;
    endfunction

    // Lanes whose eligibility changes lose their known last visit, because
    // the scan rewrites it when it passes them while they are out.
    function void set_tile_en(bit [15:0] value);
      for (int t = 0; t < TILES; t++) begin
        if (value[t] != tile_en[t]) begin
          for (int s = 0; s < SLOTS; s++) last_known[lane_of(t, s)] = 0;
        end
      end
      tile_en = value;
    endfunction

    function int pattern_length(longint unsigned ctrl);
      return 2 + int'(ctrl[12]) + int'(ctrl[13]) + int'(ctrl[14]) + int'(ctrl[15]) + int'(ctrl[16]) +
          int'(ctrl[21]);
    endfunction

    // Operations, element widths and parts that nk_vseq issues, from the
    // table of the image check
    function bit issued(longint unsigned ctrl);
      int op = int'(ctrl[6:0]);
      int sew = int'(ctrl[9:8]);
      int part = int'(ctrl[20:18]);
      if (ctrl[7]) begin
        if (op == 0 || (op >= 4 && op <= 7)) return part == 0;
        if (op <= 15) return part == 0 && sew < 3;
        return 0;
      end
      if (op <= 27 || (op >= 44 && op <= 53) || (op >= 64 && op <= 71) || (op >= 80 && op <= 87))
        return part == 0;
      if ((op >= 28 && op <= 35) || op == 42 || op == 43 || op == 54 || op == 55 || op == 88 || op == 89)
        return part <= 1 && sew < 3;
      if (op == 36 || op == 39) return part <= 1 && sew >= 1;
      if (op == 37 || op == 40) return part <= 3 && sew >= 2;
      if (op == 38 || op == 41) return sew == 3;
      return 0;
    endfunction

    // PAT_COUNT write: the patterns are found by walking the lengths, and
    // every control word must name its index and the count and an
    // operation that nk_vseq issues
    function void set_pat_count(int count);
      int addr = 0;
      pat_count = count;
      pat_addr.delete();
      repo_ok = count != 0;
      repo_bad_index = 0;
      repo_refused = 0;
      for (int p = 0; p < count && repo_ok; p++) begin
        longint unsigned ctrl = repo[addr];
        int len = pattern_length(ctrl);
        if (int'(ctrl[39:32]) != p || int'(ctrl[47:40]) != count || addr + len > REPO_WORDS) begin
          repo_ok = 0;
          repo_bad_index = p;
        end else if (!issued(ctrl)) begin
          repo_ok = 0;
          repo_bad_index = p;
          repo_refused = 1;
        end else begin
          pat_addr.push_back(addr);
          addr += len;
        end
      end
      for (int l = 0; l < LANES; l++) rec_pidx[l] = 0;
      pend_valid = 0;
    endfunction

    function bit slot_out(int tile, int slot);
      return fenced[tile][slot] || unusable[tile][slot] || worn[tile][slot];
    endfunction

    function bit eligible(int lane);
      int t = lane / SLOTS;
      int s = lane % SLOTS;
      return tile_en[t] && !slot_out(t, s);
    endfunction
    // A pending retest is dropped when its lane leaves the schedule
    function void check_pending();
      if (pend_valid && !eligible(pend_lane)) pend_valid = 0;
    endfunction

    // ---------------------------------------------------------------- due rule
    function int k_used(int lane);
      return clamp(rec_k[lane], ivl_min, ivl_max);
    endfunction

    function bit surely_not_due(int lane, longint at);
      longint ivl = longint'(1) << k_used(lane);
      return (at - last_end[lane]) < (ivl - 1) * tick_cycles - slack;
    endfunction

    function bit surely_due(int lane, longint at);
      longint ivl = longint'(1) << k_used(lane);
      return (at - last_end[lane]) >= (ivl + 1) * tick_cycles + slack;
    endfunction

    // ---------------------------------------------------------------- visit events
    function void visit_start();
      compares++;
      if (in_visit) err("visit started while another runs");
      if ((!test_en && off_cycles > START_LAG) || pat_count == 0) err("visit started while tests are off");
      if (!repo_ok) err("visit started from a repository that does not match PAT_COUNT");
      check_pending();
      if (stored - acked > TABLE - 2)
        err($sformatf("visit started with %0d entries held", stored - acked));
      in_visit = 1;
      lane_known = 0;
      v_start = ecyc;
      v_retest_visit = pend_valid;
      v_pend = 0;
      if (!pend_valid) begin
        v_step   = steps[(step_idx<steps_len)?step_idx : 0];
        step_idx = (step_idx + 1 >= steps_len) ? 0 : step_idx + 1;
      end else retest_visits++;
      v_retest = pend_valid;
      v_fail_seen = 0;
      v_skip = 0;
      v_done = 0;
      visits++;
    endfunction

    // The lane is known from the first command of the visit.
    function void identify(int tile, int slot);
      int lane = lane_of(tile, slot);
      lane_known = 1;
      compares += 2;
      v_lane = lane;
      v_tile = tile;
      v_slot = slot;
      if (!eligible(lane))
        err($sformatf("visit of lane %0d.%0d that is out of the schedule", tile, slot));
      if (v_retest_visit) begin
        if (lane != pend_lane)
          err($sformatf("visit of lane %0d.%0d ahead of the pending retest of lane %0d.%0d", tile,
                        slot, pend_lane / SLOTS, pend_lane % SLOTS));
        v_k = k_used(lane);
        v_d = clamp(rec_d[lane], dep_min, dep_max);
        v_count = 1;
        v_report = 0;
        rec_pidx[lane] = pend_pidx;
        expect_pattern();
        return;
      end
      if (last_known[lane] && surely_not_due(lane, v_start)) begin
        err($sformatf(
            "lane %0d.%0d visited %0d cycles after its last visit, interval 2^%0d ticks",
            tile,
            slot,
            v_start - last_end[lane],
            k_used(
                lane
            )
            ));
      end

      // Round robin: no lane passed over since the previous visit was due then
      for (int n = (prev_lane + 1) % LANES; n != lane; n = (n + 1) % LANES) begin
        if (eligible(n) && last_known[n] && surely_due(n, prev_end)) begin
          err($sformatf(
              "lane %0d.%0d was due but lane %0d.%0d was visited first",
              n / SLOTS,
              n % SLOTS,
              tile,
              slot
              ));
        end
      end
      v_k = k_used(lane);
      v_d = clamp(rec_d[lane], dep_min, dep_max);
      v_count = ((1 << v_d) < pat_count) ? (1 << v_d) : pat_count;
      v_report = ut_visits != 0 && rec_skip[lane] + 1 >= ut_visits && !ut_bits[lane];
      expect_pattern();
    endfunction

    function void expect_pattern();
      int addr = pat_addr[rec_pidx[v_lane]];
      longint unsigned ctrl = repo[addr];
      int codes[$];
      exp_words.delete();
      exp_data.delete();
      codes.push_back(0);
      for (int b = 0; b < 4; b++) if (ctrl[12+b]) codes.push_back(1 + b);
      codes.push_back(5);
      if (ctrl[16]) codes.push_back(6);
      if (ctrl[21]) codes.push_back(7);
      foreach (codes[n]) begin
        exp_words.push_back(codes[n]);
        exp_data.push_back(repo[(addr+n)%REPO_WORDS]);
      end
      // Operands left out of a seeded pattern follow, from the seed
      if (ctrl[63:48] != 0) begin
        longint unsigned value = {ctrl[63:48], ctrl[63:48] ^ 16'h9e37, ~ctrl[63:48], ctrl[63:48] ^ 16'h79b9};
        for (int b = 0; b < 4; b++) begin
          value = value ^ (value << 13);
          value = value ^ (value >> 7);
          value = value ^ (value << 17);
          if (!ctrl[12+b]) begin
            exp_words.push_back(1 + b);
            exp_data.push_back(value);
          end
        end
      end
    endfunction

    function void on_word(int tile, int slot, int code, longint unsigned data);
      if (!in_visit) begin
        err("test bus word outside a visit");
        return;
      end
      if (!lane_known) identify(tile, slot);
      if (tile != v_tile || slot != v_slot)
        err($sformatf("word to %0d.%0d during visit of %0d.%0d", tile, slot, v_tile, v_slot));
      if (armed) err("word while a test is armed");
      if (exp_words.size() == 0) begin
        err($sformatf("unexpected word code %0d", code));
        return;
      end
      compares++;
      if (code != exp_words[0] || data != exp_data[0]) begin
        err($sformatf(
            "word code %0d data %h, expected code %0d data %h (lane %0d.%0d pattern %0d)",
            code,
            data,
            exp_words[0],
            exp_data[0],
            tile,
            slot,
            rec_pidx[v_lane]
            ));
      end
      void'(exp_words.pop_front());
      void'(exp_data.pop_front());
    endfunction

    // step is the clock controller's step when the ARM arrives
    function void on_arm(int tile, int slot, int step, bit settled, int temp);
      if (!in_visit || !lane_known) begin
        err("ARM outside a visit");
        return;
      end
      compares++;
      if (tile != v_tile || slot != v_slot) err("ARM to another lane");
      if (exp_words.size() != 0)
        err($sformatf("ARM with %0d pattern words missing", exp_words.size()));
      if (!settled) err("ARM while a clock step handshake is open");
      if (step != (v_retest ? 0 : v_step))
        err($sformatf("ARM at step %0d, expected %0d", step, v_retest ? 0 : v_step));
      if (armed) err("second ARM before the answer");
      armed  = 1;
      v_temp = temp;
    endfunction

    // Returns 1 when the visit ends with this answer
    function bit on_answer(int result, longint unsigned ts, int step);
      entry_t e;
      bit     ended = 0;
      if (!armed) begin
        err("answer without ARM");
        return 0;
      end
      armed = 0;
      e.ts = ts;
      e.tile = v_tile;
      e.slot = v_slot;
      e.fail = result == RES_FAIL;
      e.pidx = rec_pidx[v_lane];
      e.step = step;
      e.retest = v_retest;
      e.untested = 0;
      e.temp = v_temp;
      if (result == RES_ABORTED) begin
        skips++;
        if (v_retest) begin
          // The retest stays pending and is taken next, at step 0
          v_pend = 1;
          pend_pidx = rec_pidx[v_lane];
          retests_pending++;
          advance();
        end else begin
          v_skip = 1;
          if (v_report) begin
            e.fail = 0;
            e.untested = 1;
            log_entry(e);
            ut_bits[v_lane] = 1;
            untested_reports++;
            if (ut_ie) ut_irqs++;
          end
        end
        return 1;
      end
      log_entry(e);
      if (v_retest) begin
        advance();
        if (result == RES_FAIL) decide_fence(v_tile, v_slot);
        else fails_unconfirmed++;
        ended = 1;
      end else if (result == RES_FAIL) begin
        v_fail_seen = 1;
        v_retest = 1;
        expect_pattern();
      end else begin
        advance();
        v_done++;
        if (v_done == v_count) ended = 1;
        else expect_pattern();
      end
      return ended;
    endfunction

    function void advance();
      rec_pidx[v_lane] = (rec_pidx[v_lane] + 1 >= pat_count) ? 0 : rec_pidx[v_lane] + 1;
    endfunction

    function void log_entry(entry_t e);
      int held = stored - acked;
      if (!e.fail && !e.untested && held >= TABLE - 2) begin
        drops++;
        since_drop = (since_drop == 'hffff) ? since_drop : since_drop + 1;
        return;
      end
      if (held >= TABLE) err("fail entry with a full table");
      e.drop = since_drop;
      since_drop = 0;
      expected.push_back(e);
      stored++;
    endfunction

    // Called once the clock step is back at nominal
    function void visit_end(longint at);
      int lane = v_lane;
      in_visit = 0;
      if (!lane_known) begin
        err("visit ended without a command");
        return;
      end
      if (v_skip && !v_retest_visit) rec_skip[lane] = (rec_skip[lane] == 7) ? 7 : rec_skip[lane] + 1;
      else if (!v_retest_visit) rec_skip[lane] = 0;
      pend_valid = v_pend;
      pend_lane  = lane;
      if (v_retest_visit) begin
        rec_k[lane] = v_k;
        rec_d[lane] = v_d;
      end else if (v_fail_seen) begin
        rec_k[lane] = clamp((v_k > 0) ? v_k - 1 : 0, ivl_min, ivl_max);
        if (rec_k[lane] < v_k) halvings++;
        rec_d[lane] = (v_d < dep_max) ? v_d + 1 : dep_max;
        rec_clean[lane] = 0;
      end else if (v_skip) begin
        rec_k[lane] = v_k;
        rec_d[lane] = v_d;
      end else begin
        rec_clean[lane]++;
        rec_k[lane] = v_k;
        rec_d[lane] = v_d;
        if (rec_clean[lane] >= ((clean_rounds == 0) ? 1 : clean_rounds)) begin
          rec_k[lane] = clamp(v_k + 1, ivl_min, ivl_max);
          if (rec_k[lane] > v_k) doublings++;
          rec_d[lane] = (v_d > dep_min) ? v_d - 1 : dep_min;
          rec_clean[lane] = 0;
        end
      end
      last_end[lane] = at;
      last_known[lane] = 1;
      prev_lane = lane;
      prev_end = at;
    endfunction

    // ---------------------------------------------------------------- fence and spare
    function void decide_fence(int tile, int slot);
      int lane_idx = -1;
      int spare = -1;
      bit [4:0] used = 0;
      for (int l = 0; l < 4; l++) begin
        used[map[tile][l]] = 1;
        if (map[tile][l] == slot) lane_idx = l;
      end
      for (int s = 0; s < SLOTS; s++) if (!used[s]) spare = s;
      if (slot_out(tile, slot)) return;
      if (lane_idx < 0) begin
        unusable[tile][slot] = 1;
        exp_irq.push_back(3);
      end else if (slot_out(tile, spare)) begin
        worn[tile][slot] = 1;
        exp_irq.push_back(1);
      end else begin
        map_req_t r;
        fenced[tile][slot] = 1;
        map[tile][lane_idx] = spare;
        r.copy = 1;
        r.from = slot;
        r.to = spare;
        r.map = map_word(tile);
        exp_map.push_back(r);
        exp_irq.push_back(0);
      end
    endfunction

    function int map_word(int tile);
      return map[tile][0] | (map[tile][1] << 3) | (map[tile][2] << 6) | (map[tile][3] << 9);
    endfunction

    function int lane_cfg(int tile);
      return map_word(tile) | (int'(fenced[tile]) << 16) | (int'(unusable[tile]) << 21) |
          (int'(worn[tile]) << 26);
    endfunction

    // LANE_CFG write: returns 1 when accepted
    function bit write_lane_cfg(int tile, int value);
      bit [4:0] used = 0;
      int       count = 0;
      int       new_map             [4];
      bit [4:0] f = 5'(value >> 16);
      bit [4:0] u = 5'(value >> 21);
      bit [4:0] w = 5'(value >> 26);
      bit       moves = 0;
      for (int l = 0; l < 4; l++) begin
        new_map[l] = (value >> (3 * l)) & 7;
        if (new_map[l] < SLOTS && !used[new_map[l]]) begin
          used[new_map[l]] = 1;
          count++;
        end
      end
      if (count != 4 || (used & (f | u)) != 0) return 0;
      for (int l = 0; l < 4; l++) begin
        if (new_map[l] != map[tile][l]) moves = 1;
        map[tile][l] = new_map[l];
      end
      for (int s = 0; s < SLOTS; s++) begin
        if ((f[s] | u[s] | w[s]) != slot_out(tile, s)) last_known[lane_of(tile, s)] = 0;
      end
      fenced[tile] = f;
      unusable[tile] = u;
      worn[tile] = w;
      if (moves) begin
        map_req_t r;
        r.copy = 0;
        r.from = 0;
        r.to   = 0;
        r.map  = map_word(tile);
        exp_map.push_back(r);
      end
      return 1;
    endfunction

    // ---------------------------------------------------------------- history drain
    function void on_ring_entry(longint unsigned word0, longint unsigned word1);
      entry_t e;
      if (expected.size() == 0) begin
        err($sformatf("ring entry %h %h with none expected", word1, word0));
        return;
      end
      e = expected.pop_front();
      compares++;
      if (word0 != e.ts || word1 != pack_word1(e)) begin
        err($sformatf("ring entry %h %h, expected %h %h", word1, word0, pack_word1(e), e.ts));
      end
    endfunction

  endclass

endpackage
