/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package brc_afd_commit_tests_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;
  import brc_afd_review_tests_pkg::*;

  // class whose default or shared profile turns through three profiles of its own
  typedef struct {
    bit [2:0] cls;
    bit       shared;
    int       base;
    int       phase;
    bit       by_floor;
  } lane_t;

  typedef enum {
    ITEM_PROBE,
    ITEM_REPEAT,
    ITEM_OVERFLOW,
    ITEM_METER
  } item_kind_e;

  typedef struct {
    item_kind_e      kind;
    int              lane;
    bit [63:0]       sig;
    bit [2:0]        cls;
    bit [11:0]       set;
    longint unsigned at;
    int              offset;
    int              swap;
    int              gen;
    int              installed;
  } swap_item_t;

  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit        refused;
    longint    eval_at;
    string     what;
  } access_t;

  // commits chained at their tightest timing under a descriptor in every cycle, each generation
  // moving the window, the class profiles and the profile contents so that verdicts flip at the swap
  class test_commit_edge extends table_test;
    localparam int LAST_GEN = 10;
    localparam bit [23:0] SHARE = 24'h00_2000;
    localparam bit [15:0] OPEN_WEIGHT = 16'hffff;
    localparam bit [20:0] OPEN_FLOOR = 21'h1f_ffff;
    localparam bit [20:0] METER_FLOOR = 21'd4096;
    localparam bit [13:0] METER_LEN = 14'd16383;
    localparam bit [2:0] METER_CLASS = 3'd4;
    localparam int SPAN = 8;

    lane_t           lanes      [5];
    bit       [11:0] fresh_sets [$];
    bit       [63:0] overflow   [8] [$];
    swap_item_t      items      [$];
    longint unsigned swaps      [int];
    int              lane_turn;
    int              n_refused;

    function new();
      super.new("commit_edge");
    endfunction

    virtual function longint unsigned budget();
      return 600_000;
    endfunction

    // generation settings

    function int unsigned window_k(int g);
      if (g == 0) return 16;
      return (g % 2 == 1) ? 14 : 16;
    endfunction

    function bit lane_open(int lane, int g);
      return (g + lanes[lane].phase) % 2 == 1;
    endfunction

    function int lane_profile(int lane, int g);
      return lanes[lane].base + g % 3;
    endfunction

    // the pointed profile and the next one in turn share the lane's polarity and the third has the
    // other, so a commit flips only the newly pointed profile, and both the previous pointer and the
    // previous contents of the new one give the opposite verdict
    function bit profile_open(int g, int p);
      foreach (lanes[l]) begin
        if (p >= lanes[l].base && p < lanes[l].base + 3) begin
          int r;
          r = p - lanes[l].base;
          if (r == g % 3 || r == (g + 1) % 3) return lane_open(l, g);
          return !lane_open(l, g);
        end
      end
      fail($sformatf("profile %0d belongs to no lane", p));
      return 0;
    endfunction

    function int lane_of_profile(int p);
      foreach (lanes[l]) if (p >= lanes[l].base && p < lanes[l].base + 3) return l;
      return -1;
    endfunction

    function bit [31:0] weight_of(int g, int p);
      int l;
      if (p == 0) return 0;
      l = lane_of_profile(p);
      return (profile_open(g, p) && !lanes[l].by_floor) ? 32'(OPEN_WEIGHT) : 0;
    endfunction

    function bit [31:0] floor_of(int g, int p);
      int l;
      if (p == 0) return 32'(METER_FLOOR);
      l = lane_of_profile(p);
      return (profile_open(g, p) && lanes[l].by_floor) ? 32'(OPEN_FLOOR) : 0;
    endfunction

    function bit [31:0] class_ctrl(int g, int c);
      bit [31:0] value;
      value = 32'h0000_0644;
      foreach (lanes[l]) begin
        if (lanes[l].cls != 3'(c)) continue;
        if (lanes[l].shared) value[23:20] = 4'(lane_profile(l, g));
        else value[19:16] = 4'(lane_profile(l, g));
      end
      return value;
    endfunction

    // writes from generation g-1 to g
    function void generation_writes(int g, ref access_t writes[$]);
      access_t list[$];
      access_t last;
      int      pick;
      int      lane;
      writes.delete();
      foreach (lanes[l]) begin
        int p;
        p = lane_profile(l, g);
        list.push_back('{1, prof_reg(p, 0), weight_of(g, p), 0, -1, $sformatf("PROF_WEIGHT[%0d]", p)});
        list.push_back('{1, prof_reg(p, 1), floor_of(g, p), 0, -1, $sformatf("PROF_FLOOR[%0d]", p)});
        list.push_back('{1, cls_reg(int'(lanes[l].cls), TB_CLS_CTRL), class_ctrl(g, int'(lanes[l].cls)),
                         0, -1, $sformatf("CLS_CTRL[%0d]", lanes[l].cls)});
      end
      list.push_back('{1, TB_WIN_CFG, 32'(window_k(g)), 0, -1, "WIN_CFG"});

      // the last write before COMMIT turns between the window, a class's profiles and a profile's contents
      lane = (g + int'(seed)) % 5;
      case ((g + int'(seed)) % 3)
        0: pick = list.size() - 1;
        1: pick = 3 * lane + 2;
        default: pick = 3 * lane + (lanes[lane].by_floor ? 1 : 0);
      endcase
      last = list[pick];
      list.delete(pick);
      while (list.size() != 0) begin
        int i;
        i = int'(env.rng.below(list.size()));
        writes.push_back(list[i]);
        list.delete(i);
      end
      writes.push_back(last);
    endfunction

    // write that must be refused, and would change classes 0 and 7 or the meter if taken
    function access_t poison(int k);
      case (k % 4)
        0: return '{1, prof_reg(0, 0), 32'h0000_ffff, 1, -1, "PROF_WEIGHT[0]"};
        1: return '{1, cls_reg(0, TB_CLS_CTRL), 32'h00ff_0644, 1, -1, "CLS_CTRL[0]"};
        2: return '{1, prof_reg(0, 1), 32'h0000_0000, 1, -1, "PROF_FLOOR[0]"};
        default: return '{1, cls_reg(7, TB_CLS_CTRL), 32'h00ee_0644, 1, -1, "CLS_CTRL[7]"};
      endcase
    endfunction

    function void check_plan();
      for (int g = 2; g <= LAST_GEN; g++)
      foreach (lanes[l]) begin
        int now;
        int earlier;
        now = lane_profile(l, g);
        earlier = lane_profile(l, g - 1);
        check(profile_open(g, now) == lane_open(l, g) && lane_open(l, g) != lane_open(l, g - 1) &&
              profile_open(g, earlier) != lane_open(l, g) && profile_open(g - 1, now) != lane_open(l, g),
              $sformatf("profile plan of lane %0d does not flip every verdict at generation %0d", l, g));
      end
    endfunction

    // status polling

    // STATUS read in cycle e, with the commit of generation g carried out in b
    function void check_status(longint unsigned e, bit [31:0] data, longint unsigned b, int g);
      bit       pending;
      bit [7:0] gen;
      pending = e <= b + 13;
      gen = 8'((e <= b) ? g - 1 : g);
      check(data[1] == pending && data[15:8] == gen, $sformatf(
            "STATUS read in %0d (swap in %0d): COMMIT_PENDING %0b GEN %0d, expected %0b and %0d", e, b,
            data[1], data[15:8], pending, gen));
    endfunction

    // STATUS read back to back until the commit has cleared or cycle stop is near, returning the
    // read still queued
    task poll(longint unsigned b, int g, bit to_clear, longint unsigned stop, output int queued,
              output longint unsigned reads);
      int ids[$];
      reads = 0;
      ids.push_back(env.apb_post(0, TB_STATUS, 0));
      ids.push_back(env.apb_post(0, TB_STATUS, 0));
      forever begin
        bit        err;
        bit [31:0] data;
        apb_wait(ids[0], err, data);
        check(!err, "STATUS read refused");
        check_status(env.apb_rsp[ids[0]].complete_cycle - 1, data, b, g);
        void'(ids.pop_front());
        reads++;
        if (to_clear ? !data[1] : env.tcycle + 6 >= stop) break;
        ids.push_back(env.apb_post(0, TB_STATUS, 0));
      end
      queued = ids[0];
    endtask

    task finish_read(int id, longint unsigned b, int g);
      bit        err;
      bit [31:0] data;
      apb_wait(id, err, data);
      check(!err, "STATUS read refused");
      check_status(env.apb_rsp[id].complete_cycle - 1, data, b, g);
    endtask

    // shadow writes from the first cycle after the refill of b_prev, the last one just before COMMIT,
    // then a refused COMMIT and a refused shadow write
    task generation(int g, longint unsigned b_prev, output longint unsigned b);
      access_t         writes      [$];
      access_t         seq         [$];
      int              ids         [$];
      int              queued;
      int              phase;
      bit              exact;
      longint unsigned reads;
      longint unsigned first_write;
      longint unsigned commit_eval;
      longint          previous;
      int              read_at;

      exact = (g + int'(seed)) % 4 != 0;
      phase = (g + int'(seed)) % 4 - 1;
      generation_writes(g, writes);

      // the refilled window length is read back before it is written, and after the first write
      if (writes[0].addr == TB_WIN_CFG) begin
        access_t first;
        first = writes[0];
        writes[0] = writes[1];
        writes[1] = first;
      end
      read_at = 1 + int'(env.rng.below(writes.size() - 1));
      foreach (writes[i]) if (writes[i].addr == TB_WIN_CFG && i < read_at) read_at = i;
      foreach (writes[i]) begin
        if (i == read_at) seq.push_back('{0, TB_WIN_CFG, 0, 0, -1, "WIN_CFG read"});
        seq.push_back(writes[i]);
      end
      seq.push_back('{1, TB_COMMIT, 1, 0, -1, "COMMIT"});
      seq.push_back('{1, TB_COMMIT, 1, 1, -1, "COMMIT again"});
      seq.push_back(poison(g));

      if (exact) begin
        // four refused tries in the drain, then the first shadow write in b_prev + 14 + phase
        poll(b_prev, g - 1, 0, b_prev - 40, queued, reads);
        finish_read(queued, b_prev, g - 1);
        for (int k = 1; k <= 4; k++) begin
          access_t attempt;
          int      offset;
          offset = 14 + phase - 3 * k;
          attempt = poison(g + k);
          attempt.eval_at = longint'(b_prev) + longint'(offset);
          seq.push_front(attempt);
        end
        foreach (seq[i]) if (i == 4) seq[i].eval_at = longint'(b_prev) + 64'(14 + phase);
        foreach (seq[i])
        ids.push_back(env.apb_post(seq[i].write, seq[i].addr, seq[i].data, 4'hf,
                                   (seq[i].eval_at < 0) ? -1 : seq[i].eval_at - 1));
      end else begin
        poll(b_prev, g - 1, 1, 0, queued, reads);
        foreach (seq[i]) ids.push_back(env.apb_post(seq[i].write, seq[i].addr, seq[i].data));
        finish_read(queued, b_prev, g - 1);
      end

      // every transfer three cycles after the one before, refusals exactly as planned
      previous = exact ? -1 : longint'(env.apb_rsp[queued].complete_cycle) - 1;
      first_write = 0;
      commit_eval = 0;
      foreach (ids[i]) begin
        bit              err;
        bit [31:0]       data;
        longint unsigned e;
        apb_wait(ids[i], err, data);
        e = env.apb_rsp[ids[i]].complete_cycle - 1;
        if (previous >= 0)
          check(longint'(e) == previous + 3, $sformatf(
                "generation %0d: %s carried out in %0d, not three cycles after the transfer before (%0d)",
                g, seq[i].what, e, previous));
        if (seq[i].eval_at >= 0)
          check(longint'(e) == seq[i].eval_at, $sformatf("generation %0d: %s carried out in %0d, planned %0d", g,
                                                         seq[i].what, e, seq[i].eval_at));
        previous = longint'(e);
        check(err == seq[i].refused, $sformatf(
              "generation %0d: %s of 0x%08h in %0d (swap in %0d): pslverr %0b, expected %0b", g, seq[i].what,
              seq[i].data, e, b_prev, err, seq[i].refused));
        if (seq[i].refused) n_refused++;
        if (!seq[i].write && !err)
          check(data[4:0] == 5'(window_k(g - 1)), $sformatf(
                "generation %0d: WIN_CFG read %0d after the refill, active window 2^%0d", g, data[4:0],
                window_k(g - 1)));
        if (seq[i].write && !seq[i].refused && first_write == 0) first_write = e;
        if (seq[i].addr == TB_COMMIT && !seq[i].refused) commit_eval = e;
      end

      check(first_write >= b_prev + 14, $sformatf(
            "generation %0d: first shadow write accepted in %0d, before b+14 of the swap in %0d", g, first_write,
            b_prev));
      if (exact)
        check(first_write == b_prev + 14 + 64'(phase), $sformatf(
              "generation %0d: first shadow write in %0d, planned b+%0d", g, first_write, 14 + phase));

      // the commit lands at the end of the window that started after b_prev
      b = b_prev + (64'd1 << window_k(g - 1));
      check(commit_eval + 1 <= b && env.next_boundary() == b && env.commit_pending, $sformatf(
            "generation %0d: COMMIT in %0d does not wait for the swap in %0d (mirror %0d)", g, commit_eval, b,
            env.next_boundary()));
      $display("commit_edge: generation %0d %s: %0d STATUS reads, first shadow write in b+%0d, COMMIT in b+%0d, swap in %0d (2^%0d)",
               g, exact ? $sformatf("tries to b+%0d", 14 + phase) : "polled", reads, first_write - b_prev,
               commit_eval - b_prev, b, window_k(g));
    endtask

    // traffic around a swap

    function bit [63:0] fresh_sig(output bit [11:0] set);
      bit [63:0] sig;
      if (fresh_sets.size() == 0) begin
        fail("out of reserved sets");
        set = 0;
        return 0;
      end
      set = fresh_sets.pop_front();
      sig = sig_for_set(TB_KEY_RESET, set, 32'(env.rng.next64()), 20'(env.rng.next64()));
      if (set_of(TB_KEY_RESET, sig) != set) fail("signature construction disagrees with afd_hash");
      return sig;
    endfunction

    // the meter is a new flow of 16,383 bytes against a floor of 4,096 bytes per 2^14 cycles, whose
    // verdict a window shift of 0 in place of 2, or the reverse, changes with probability 3/4
    function void plan_swap(int g, longint unsigned b);
      int first[$];
      int special;
      if (g % 4 == 0 || g % 4 == 1) special = -1;
      else begin
        special = (lane_turn + int'(seed)) % 5;
        lane_turn++;
      end
      for (int i = -SPAN; i <= SPAN; i++) begin
        swap_item_t it;
        int         pick;
        pick = (i == 1) ? special : (i + SPAN + g) % 6;
        if (pick == 5) pick = -1;
        it.lane = pick;
        it.at = b + 64'(i);
        it.offset = i;
        it.swap = g;
        it.gen = (i <= 0) ? g - 1 : g;
        it.installed = it.gen;
        if (pick < 0) begin
          it.kind = ITEM_METER;
          it.cls = METER_CLASS;
          it.sig = fresh_sig(it.set);
          plan.send(it.at, it.sig, it.cls, METER_LEN);
        end else if (lanes[pick].shared) begin
          it.kind = ITEM_OVERFLOW;
          it.cls = lanes[pick].cls;
          it.sig = overflow[it.cls][env.rng.below(overflow[it.cls].size())];
          it.set = set_of(TB_KEY_RESET, it.sig);
          plan.send(it.at, it.sig, it.cls, 14'(env.rng.range(64, 600)));
        end else begin
          it.kind = ITEM_PROBE;
          it.cls = lanes[pick].cls;
          it.sig = fresh_sig(it.set);
          plan.send(it.at, it.sig, it.cls, length());
          first.push_back(items.size());
        end
        items.push_back(it);
      end
      foreach (first[k]) begin
        swap_item_t it;
        it = items[first[k]];
        it.kind = ITEM_REPEAT;
        it.at = b + 64'(SPAN) + 64'(1 + k);
        it.offset = SPAN + 1 + k;
        it.gen = g;
        plan.send(it.at, it.sig, it.cls, length());
        items.push_back(it);
      end
    endfunction

    // verdict from the profile plan, not from the model, unknown for the meter
    function bit expected_admit(swap_item_t it, int g, output bit known);
      known = 1;
      case (it.kind)
        ITEM_PROBE, ITEM_OVERFLOW: return profile_open(g, lane_profile(it.lane, g));
        ITEM_REPEAT: return profile_open(g, lane_profile(it.lane, it.installed));
        default: begin
          known = 0;
          return 0;
        end
      endcase
    endfunction

    function string offset_text(int offset);
      return (offset < 0) ? $sformatf("b%0d", offset) : $sformatf("b+%0d", offset);
    endfunction

    function void check_items();
      int        at_index[longint unsigned];
      int        seen_flip;
      int        meters;
      bit [13:0] flow_of [bit [63:0]];
      index_log(at_index);

      foreach (items[k]) begin
        swap_item_t      it;
        review_verdict_t v;
        bit              known;
        bit              admit;
        string           what;
        it = items[k];
        what = $sformatf("swap %0d in %0d, %s of class %0d in %s", it.swap, swaps[it.swap], it.kind.name(),
                         it.cls, offset_text(it.offset));
        if (!at_index.exists(it.at) || stim.log[at_index[it.at]].sig != it.sig ||
            stim.log[at_index[it.at]].cls != it.cls) begin
          fail($sformatf("%s: not accepted in its cycle", what));
          continue;
        end
        v = stim.log[at_index[it.at]];
        admit = expected_admit(it, it.gen, known);

        case (it.kind)
          ITEM_OVERFLOW:
          check(v.shared && v.flow == 14'(it.cls), $sformatf("%s: charged to flow %0h shared %0b", what, v.flow,
                                                             v.shared));
          ITEM_REPEAT:
          check(!v.shared && flow_of.exists(it.sig) && v.flow == flow_of[it.sig], $sformatf(
                "%s: flow %0h shared %0b is not the way the flow was given", what, v.flow, v.shared));
          default: begin
            check(!v.shared && v.flow == {2'd0, it.set}, $sformatf(
                  "%s: new flow in reserved set %0d charged to flow %0h shared %0b", what, it.set, v.flow, v.shared));
            flow_of[it.sig] = v.flow;
          end
        endcase
        if (known)
          check(v.admit == admit, $sformatf("%s: admit %0b, the settings of generation %0d give %0b", what,
                                            v.admit, it.gen, admit));

        // in b+1 the settings of the previous generation give the other verdict
        if (it.offset == 1) begin
          if (it.kind == ITEM_METER) begin
            meters++;
            check(window_k(it.gen) != window_k(it.gen - 1), "meter in b+1 without a change of window");
          end else if (known) begin
            bit old_known;
            check(expected_admit(it, it.gen - 1, old_known) != admit, $sformatf(
                  "%s: same verdict with the settings before the swap", what));
            seen_flip++;
          end
        end
      end
      check(seen_flip >= 4 && meters >= 3, $sformatf(
            "b+1 held %0d descriptors whose verdict flips with the swap and %0d meters", seen_flip, meters));
      $display("commit_edge: %0d descriptors around %0d swaps, %0d flipping in b+1, %0d meters in b+1",
               items.size(), LAST_GEN - 1, seen_flip, meters);
    endfunction

    // every new flow kept the default profile stamped on its first descriptor
    task check_records();
      foreach (items[k]) begin
        bit [31:0] status;
        bit [31:0] flags;
        int        want;
        if (items[k].kind != ITEM_PROBE) continue;
        want = lane_profile(items[k].lane, items[k].gen);
        command(TB_OP_LOOKUP, items[k].sig, items[k].cls, 0, 0, 0, status);
        read_reg(TB_CMD_RES_FLAGS, flags);
        check(status[1] && !status[2] && status[3] && status[29:16] == {2'd0, items[k].set} &&
              int'(flags[11:8]) == want, $sformatf(
              "swap %0d, new flow in %s: status 0x%08h profile %0d, expected a hit in set %0d with profile %0d",
              items[k].swap, offset_text(items[k].offset), status, flags[11:8],
              items[k].set, want));
      end
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      bit        [11:0] full_set[8];
      bit        [31:0] status;
      longint unsigned  b;
      int               queued;
      longint unsigned  reads;
      int               at_index[longint unsigned];

      lanes[0] = '{3'd1, 0, 1, 0, 0};
      lanes[1] = '{3'd3, 0, 4, 1, 1};
      lanes[2] = '{3'd2, 1, 10, 1, 0};
      lanes[3] = '{3'd5, 0, 7, 0, 1};
      lanes[4] = '{3'd6, 1, 13, 0, 1};
      check_plan();

      foreach (lanes[l]) begin
        if (!lanes[l].shared) continue;
        full_set[lanes[l].cls] = reserve_set();
        sigs_in_set(TB_KEY_RESET, full_set[lanes[l].cls], 10, overflow[lanes[l].cls]);
      end
      for (int i = 0; i < 200; i++) fresh_sets.push_back(reserve_set());
      pool = make_background(160, 8'hff, 100);
      pool.enabled = 0;
      make_stim(pool);

      // generation 1: share fixed at 1,024 bytes per 2^14 cycles, meter floor in profile 0
      wait_t0();
      for (int p = 0; p < 16; p++) begin
        write_expect(prof_reg(p, 0), weight_of(1, p));
        write_expect(prof_reg(p, 1), floor_of(1, p));
      end
      foreach (lanes[l]) write_expect(cls_reg(int'(lanes[l].cls), TB_CLS_CTRL), class_ctrl(1, int'(lanes[l].cls)));
      start(window_k(1), 0, SHARE);
      swaps[1] = env.next_boundary();
      check(swaps[1] == (64'd1 << window_k(0)) - 1, "first window mirror out of step");

      // the full sets of the shared lanes hold four pinned flows each
      foreach (lanes[l]) begin
        bit [2:0] c;
        if (!lanes[l].shared) continue;
        c = lanes[l].cls;
        for (int i = 0; i < 4; i++) begin
          command(TB_OP_INSTALL, overflow[c][0], c, 0, 1, 0, status);
          check(status[1] && !status[2] && status[29:16] == {2'(i), full_set[c]}, $sformatf(
                "pinned install %0d of class %0d: status 0x%08h", i, c, status));
          void'(overflow[c].pop_front());
        end
      end
      pool.enabled = 1;

      for (int g = 2; g <= LAST_GEN; g++) begin
        generation(g, swaps[g-1], b);
        swaps[g] = b;
        plan_swap(g, b);
      end
      poll(swaps[LAST_GEN], LAST_GEN, 1, 0, queued, reads);
      finish_read(queued, swaps[LAST_GEN], LAST_GEN);
      while (plan.busy()) tick();
      wait_verdicts(env.tcycle);
      pool.enabled = 0;
      wait_cycles(TB_LATENCY + 4);

      check(env.gen == LAST_GEN && env.boundaries.size() == LAST_GEN, $sformatf(
            "%0d boundaries and generation %0d at the end", env.boundaries.size(), env.gen));
      for (int g = 1; g <= LAST_GEN; g++)
      check(env.boundaries[g-1] == swaps[g], $sformatf("swap %0d in %0d, window mirror %0d", g, swaps[g],
                                                        env.boundaries[g-1]));
      index_log(at_index);
      for (int g = 2; g <= LAST_GEN; g++)
      for (longint unsigned t = swaps[g] - 16; t <= swaps[g] + 24; t++)
      check(at_index.exists(t), $sformatf("no descriptor accepted in %0d, swap in %0d", t, swaps[g]));
      expect_no_forced("descriptor in every cycle");
      check(n_refused >= 4 * (LAST_GEN - 1), $sformatf("only %0d refused accesses", n_refused));
      check_items();
      check_planned("around the swaps");
      check_records();
      final_checks();
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    test_commit_edge t_edge;
    case (name)
      "commit_edge": begin
        t_edge = new();
        return t_edge;
      end
      default: return null;
    endcase
  endfunction
endpackage
