/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package brc_afd_review_tests_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;

  typedef struct {
    bit [63:0]       sig;
    bit [2:0]        cls;
    bit [13:0]       len;
    longint unsigned at;
  } review_item_t;

  typedef struct {
    bit [63:0]       sig;
    bit [2:0]        cls;
    bit [13:0]       len;
    longint unsigned acc;
    bit              admit;
    bit              shared;
    bit [13:0]       flow;
    bit              exact;
  } review_verdict_t;

  // timed descriptors ahead of an optional background pool, with every verdict logged
  class stim_review extends brc_afd_stim;
    brc_afd_env              env;
    brc_afd_stim_pool        background;
    bit                      background_on = 1;
    review_item_t            timed        [$];
    longint unsigned         quiet_lead     = 40;
    bit                      t0_armed;
    review_item_t            t0_item;
    review_verdict_t         log          [$];
    longint unsigned         on_time;

    function new(brc_afd_env test_env);
      env = test_env;
    endfunction

    // offered from cycle t on, after every earlier timed item
    function void at(longint unsigned t, bit [63:0] sig, bit [2:0] cls, bit [13:0] len);
      review_item_t item;
      item.sig = sig;
      item.cls = cls;
      item.len = len;
      item.at  = t;
      timed.push_back(item);
    endfunction

    // offered in the first cycle out of reset and held until accepted
    function void at_t0(bit [63:0] sig, bit [2:0] cls, bit [13:0] len);
      t0_item.sig = sig;
      t0_item.cls = cls;
      t0_item.len = len;
      t0_armed = 1;
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      sig = '0;
      cls = '0;
      len = '0;

      // the call in the last reset cycle plans T0
      if (env.in_reset) begin
        if (!t0_armed || env.rst_history != 3'b011) return 0;
        sig = t0_item.sig;
        cls = t0_item.cls;
        len = t0_item.len;
        t0_armed = 0;
        return 1;
      end

      if (timed.size() != 0) begin
        if (cycle >= timed[0].at) begin
          sig = timed[0].sig;
          cls = timed[0].cls;
          len = timed[0].len;
          void'(timed.pop_front());
          return 1;
        end
        if (timed[0].at <= cycle + quiet_lead) return 0;
      end
      if (background == null || !background_on) return 0;
      return background.next(cycle, sig, cls, len);
    endfunction

    // the acceptance cycle is known only for verdicts transferred at latency L, which the
    // scoreboard counts just before this call
    virtual function void on_verdict(longint unsigned cycle, bit [63:0] sig, bit [2:0] cls,
                                     bit [13:0] len, bit admit, bit shared, bit [13:0] flow);
      review_verdict_t v;
      v.sig = sig;
      v.cls = cls;
      v.len = len;
      v.acc = cycle - TB_LATENCY;
      v.admit = admit;
      v.shared = shared;
      v.flow = flow;
      v.exact = env.n_latency_13 != on_time;
      on_time = env.n_latency_13;
      log.push_back(v);
    endfunction
  endclass

  virtual class review_test extends brc_afd_test;
    stim_review stim;
    bit [11:0]  reserved[$];

    function new(string test_name);
      super.new(test_name);
    endfunction

    function bit is_reserved(bit [11:0] set);
      foreach (reserved[i]) if (reserved[i] == set) return 1;
      return 0;
    endfunction

    // background flows that stay out of the reserved sets under the given key
    function brc_afd_stim_pool background_for(bit [63:0] key, int n, bit [7:0] class_mask,
                                              int unsigned load);
      brc_afd_stim_pool pool;
      pool = new(env.rng.next64());
      while (pool.sigs.size() < n) begin
        bit [63:0] sig;
        sig = env.rng.next64();
        if (!is_reserved(set_of(key, sig))) pool.add_flow(sig, pool.pick_class(class_mask));
      end
      pool.load = load;
      return pool;
    endfunction

    // background flows that stay out of the sets a test arranges
    function brc_afd_stim_pool make_background(int n, bit [7:0] class_mask, int unsigned load);
      return background_for(TB_KEY_RESET, n, class_mask, load);
    endfunction

    // timed descriptors ahead of the pool
    virtual function void make_stim(brc_afd_stim_pool pool);
      stim = new(env);
      stim.background = pool;
      set_stim(stim);
    endfunction

    function bit [11:0] reserve_set();
      bit [11:0] set;
      do set = 12'(env.rng.below(4096)); while (is_reserved(set));
      reserved.push_back(set);
      return set;
    endfunction

    function longint unsigned window_of(longint unsigned t);
      longint unsigned n;
      foreach (env.boundaries[i]) if (env.boundaries[i] < t) n++;
      return n;
    endfunction

    function void verdicts_of(bit [63:0] sig, bit [2:0] cls, longint unsigned from,
                              longint unsigned to, ref review_verdict_t found[$]);
      found.delete();
      foreach (stim.log[i])
      if (stim.log[i].sig == sig && stim.log[i].cls == cls && stim.log[i].acc >= from &&
          stim.log[i].acc <= to)
        found.push_back(stim.log[i]);
    endfunction

    function bit accepted_in(longint unsigned t);
      foreach (stim.log[i]) if (stim.log[i].acc == t) return 1;
      return 0;
    endfunction

    function longint first_accept_from(longint unsigned t);
      foreach (stim.log[i]) if (stim.log[i].acc >= t) return longint'(stim.log[i].acc);
      return -1;
    endfunction

    function bit forced_at(longint unsigned t);
      foreach (env.forced_cycles[i]) if (env.forced_cycles[i] == t) return 1;
      return 0;
    endfunction

    task wait_verdicts(longint unsigned t);
      wait_until(t + TB_LATENCY + 2);
    endtask

    // command written so that it completes in cycle w; returns after its result is visible
    task command_at(longint unsigned w, bit [2:0] op, output bit [31:0] status);
      bit err;
      write_at(w, TB_CMD_CTRL, {29'b0, op}, err);
      if (err) fail($sformatf("CMD_CTRL write completing in %0d refused", w));
      wait_command(status);
    endtask

    // start cycle of the last command, as the model placed it
    function longint unsigned command_start();
      return env.model.pr_cycle - 9;
    endfunction

    function void final_checks();
      check(env.model.rule_errors == 0, $sformatf(
            "%0d descriptors accepted where the slot rules hold desc_ready low, or flush writes unresolved",
            env.model.rule_errors));
      foreach (stim.log[i])
      if (!stim.log[i].exact) begin
        fail($sformatf("verdict of the descriptor logged as accepted in %0d came late, so the log is unusable",
                       stim.log[i].acc));
        break;
      end
    endfunction
  endclass

  // overflow flows of two classes in full sets, one class with a shared profile of twice the weight
  class test_shared_profile extends review_test;
    localparam bit [2:0] CLS_A = 3'd3;
    localparam bit [2:0] CLS_B = 3'd5;

    longint unsigned shared_n   [2][8];
    longint unsigned shared_drop[2][8];
    longint unsigned own_n      [2][8];
    longint unsigned own_drop   [2][8];

    function new();
      super.new("review_shared_profile");
    endfunction

    virtual function longint unsigned budget();
      return 200_000;
    endfunction

    function void tally(int unsigned phase, longint unsigned first, longint unsigned last);
      foreach (stim.log[i]) begin
        longint unsigned w;
        w = window_of(stim.log[i].acc);
        if (w < first || w > last) continue;
        if (stim.log[i].shared) begin
          shared_n[phase][stim.log[i].cls]++;
          if (!stim.log[i].admit) shared_drop[phase][stim.log[i].cls]++;
        end else begin
          own_n[phase][stim.log[i].cls]++;
          if (!stim.log[i].admit) own_drop[phase][stim.log[i].cls]++;
        end
      end
    endfunction

    function real rate(longint unsigned drops, longint unsigned n);
      return (n == 0) ? 0.0 : real'(drops) / real'(n);
    endfunction

    function void report(int unsigned phase, string what);
      foreach (shared_n[phase][c]) begin
        if (c != int'(CLS_A) && c != int'(CLS_B)) continue;
        $display("%s class %0d: shared %0d dropped %0d (%.3f), own ways %0d dropped %0d", what, c,
                 shared_n[phase][c], shared_drop[phase][c],
                 rate(shared_drop[phase][c], shared_n[phase][c]), own_n[phase][c],
                 own_drop[phase][c]);
        check(shared_n[phase][c] > 2000, $sformatf(
              "%s: only %0d verdicts of class %0d charged to its shared entry", what,
              shared_n[phase][c], c));
      end
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] sigs    [$];
      bit               [63:0] resident[$];
      bit               [ 2:0] res_cls [$];
      bit               [63:0] overflow[$];
      bit               [ 2:0] ovf_cls [$];
      real                     rate_a;
      real                     rate_b;

      // sixteen full sets per class, residents ahead of the overflow flows in the rotation
      for (int s = 0; s < 32; s++) begin
        bit [2:0] c;
        c = (s < 16) ? CLS_A : CLS_B;
        sigs.delete();
        sigs_in_set(TB_KEY_RESET, reserve_set(), 8, sigs);
        for (int i = 0; i < 4; i++) begin
          resident.push_back(sigs[i]);
          res_cls.push_back(c);
          overflow.push_back(sigs[i+4]);
          ovf_cls.push_back(c);
        end
      end
      pool = new(seed);
      pool.order = POOL_ROUND_ROBIN;
      pool.len_min = 200;
      pool.len_max = 1500;
      foreach (resident[i]) pool.add_flow(resident[i], res_cls[i]);
      foreach (overflow[i]) pool.add_flow(overflow[i], ovf_cls[i]);
      make_stim(pool);

      // class A: default profile 1 (0.5), shared profile 2 (2.0); class B keeps profile 0 (1.0) for both
      wait_t0();
      write_expect(prof_reg(1, 0), 32'h0080);
      write_expect(prof_reg(2, 0), 32'h0200);
      write_expect(cls_reg(int'(CLS_A), TB_CLS_CTRL), 32'h0021_0644);
      start(14, 0, 24'hb7_1b00);
      wait_window(3);
      wait_cycles(100);

      // swap the shared profiles of the two classes under traffic
      write_expect(cls_reg(int'(CLS_A), TB_CLS_CTRL), 32'h0001_0644);
      write_expect(cls_reg(int'(CLS_B), TB_CLS_CTRL), 32'h0020_0644);
      write_expect(TB_COMMIT, 1);
      wait_window(7);
      wait_cycles(TB_LATENCY + 2);

      check(env.gen == 2, "second commit not carried out");
      tally(0, 2, 3);
      tally(1, 5, 6);
      report(0, "windows 2-3");
      report(1, "windows 5-6");

      rate_a = rate(shared_drop[0][CLS_A], shared_n[0][CLS_A]);
      rate_b = rate(shared_drop[0][CLS_B], shared_n[0][CLS_B]);
      check(rate_b > 0.2 && rate_a < 0.5 * rate_b, $sformatf(
            "shared drop rate of class %0d with weight 2 (%.3f) not well below class %0d with weight 1 (%.3f)",
            CLS_A, rate_a, CLS_B, rate_b));
      rate_a = rate(shared_drop[1][CLS_A], shared_n[1][CLS_A]);
      rate_b = rate(shared_drop[1][CLS_B], shared_n[1][CLS_B]);
      check(rate_a > 0.2 && rate_b < 0.5 * rate_a, $sformatf(
            "after the swap, shared drop rate of class %0d (%.3f) not well below class %0d (%.3f)",
            CLS_B, rate_b, CLS_A, rate_a));
      final_checks();
    endtask
  endclass

  // one set case: four ways filled in order, then new keys arriving right after a flush marker
  class flush_case;
    bit        [11:0] set;
    bit        [63:0] sig     [4];
    bit        [ 2:0] cls     [4];
    bit               pin     [4];
    bit        [63:0] new_sig [$];
    bit        [ 2:0] new_cls [$];
  endclass

  // victim choice in a set holding several classes, right after a flush of one of them
  class test_flush_classes extends review_test;
    function new();
      super.new("review_flush_classes");
    endfunction

    virtual function longint unsigned budget();
      return 120_000;
    endfunction

    function flush_case make_case(bit [11:0] set, bit [2:0] classes[4], bit pinned[4],
                                  bit [2:0] arrivals[$]);
      flush_case   fc;
      bit   [63:0] sigs[$];
      fc = new();
      fc.set = set;
      sigs_in_set(TB_KEY_RESET, set, 4 + arrivals.size(), sigs);
      for (int w = 0; w < 4; w++) begin
        fc.sig[w] = sigs[w];
        fc.cls[w] = classes[w];
        fc.pin[w] = pinned[w];
      end
      foreach (arrivals[i]) begin
        fc.new_sig.push_back(sigs[4+i]);
        fc.new_cls.push_back(arrivals[i]);
      end
      return fc;
    endfunction

    // ways filled in order: pinned ways by install, the others by a descriptor
    task fill(flush_case cases[$]);
      bit              [31:0] status;
      longint unsigned        t;
      foreach (cases[k])
      for (int w = 0; w < 4; w++)
      if (cases[k].pin[w]) begin
        command(TB_OP_INSTALL, cases[k].sig[w], cases[k].cls[w], 4'd1, 1, 0, status);
        check(!status[2] && status[29:16] == {2'(w), cases[k].set}, $sformatf(
              "pinned install into set %0d: status 0x%08h", cases[k].set, status));
      end else begin
        t = env.tcycle + 60;
        stim.at(t, cases[k].sig[w], cases[k].cls[w], 14'(env.rng.range(64, 1500)));
        wait_until(t + 4);
      end
    endtask

    // every way holds its flow, seen from one descriptor each
    task confirm(flush_case cases[$], string what);
      review_verdict_t        found[$];
      longint unsigned        from;
      from = env.tcycle + 60;
      foreach (cases[k]) for (int w = 0; w < 4; w++) stim.at(from, cases[k].sig[w], cases[k].cls[w], 14'd100);
      wait_verdicts(from + 64);
      foreach (cases[k])
      for (int w = 0; w < 4; w++) begin
        verdicts_of(cases[k].sig[w], cases[k].cls[w], from, env.tcycle, found);
        check(found.size() == 1 && !found[0].shared && found[0].flow == {2'(w), cases[k].set},
              $sformatf("%s: flow of way %0d of set %0d not in its way", what, w, cases[k].set));
      end
    endtask

    task flush_round(flush_case cases[$], bit [2:0] flushed);
      review_verdict_t        found [$];
      longint unsigned        s;
      longint unsigned        t;
      bit                     err;
      int                     placed;
      int                     free_ways;

      // every way once just ahead of the marker, then the new keys and every way again right behind it
      s = env.tcycle + 150;
      t = s - 4 * cases.size();
      foreach (cases[k]) for (int w = 0; w < 4; w++) stim.at(t, cases[k].sig[w], cases[k].cls[w], 14'd200);
      t = s + 1;
      for (int i = 0; i < 8; i++)
      foreach (cases[k])
      if (i < cases[k].new_sig.size()) stim.at(t, cases[k].new_sig[i], cases[k].new_cls[i], 14'd300);
      foreach (cases[k]) for (int w = 0; w < 4; w++) stim.at(t, cases[k].sig[w], cases[k].cls[w], 14'd400);
      write_at(s - 3, TB_FLUSH, {29'b0, flushed}, err);
      check(!err, "FLUSH refused");
      $display("flush of class %0d with its marker in %0d", flushed, s);
      wait_verdicts(s + 64);
      check(env.model.fl_marker == s, $sformatf(
            "flush marker placed in %0d, not in the gap at %0d", env.model.fl_marker, s));

      foreach (cases[k]) begin
        free_ways = 0;
        for (int w = 0; w < 4; w++) begin
          verdicts_of(cases[k].sig[w], cases[k].cls[w], s + 1, s + 64, found);
          check(found.size() == 1, "way flow not seen after the marker");
          if (found.size() == 0) continue;
          if (cases[k].pin[w] || cases[k].cls[w] != flushed)
            check(!found[0].shared && found[0].flow == {2'(w), cases[k].set}, $sformatf(
                  "set %0d: live flow of class %0d in way %0d lost after a flush of class %0d (flow %0h shared %0b)",
                  cases[k].set, cases[k].cls[w], w, flushed, found[0].flow, found[0].shared));
          else free_ways++;
        end

        // the new keys of this set land in flushed ways only, and fill them
        placed = 0;
        foreach (cases[k].new_sig[i]) begin
          verdicts_of(cases[k].new_sig[i], cases[k].new_cls[i], s + 1, s + 64, found);
          if (found.size() != 1) begin
            fail("new key not seen after the marker");
            continue;
          end
          if (found[0].shared) continue;
          placed++;
          check(cases[k].cls[found[0].flow[13:12]] == flushed && !cases[k].pin[found[0].flow[13:12]],
                $sformatf("set %0d: new key of class %0d took way %0d of a live flow", cases[k].set,
                          cases[k].new_cls[i], found[0].flow[13:12]));
        end
        check(placed == ((free_ways < cases[k].new_sig.size()) ? free_ways : cases[k].new_sig.size()),
              $sformatf("set %0d: %0d new keys placed in %0d flushed ways", cases[k].set, placed,
                        free_ways));
      end
    endtask

    virtual task body();
      brc_afd_stim_pool        pool;
      flush_case               round_one[$];
      flush_case               round_two[$];
      bit               [31:0] status;
      bit               [11:0] high_sets[6] = '{12'd4000, 12'd4001, 12'd4093, 12'd4002, 12'd4094, 12'd4095};

      // sets near the end, so that the flush sweep cannot reach them while a round runs
      foreach (high_sets[i]) reserved.push_back(high_sets[i]);
      round_one.push_back(make_case(high_sets[0], '{3, 2, 1, 1}, '{0, 0, 0, 0}, '{2, 3, 5}));
      round_one.push_back(make_case(high_sets[1], '{1, 1, 2, 4}, '{1, 0, 0, 0}, '{4, 2}));
      round_one.push_back(make_case(high_sets[2], '{2, 1, 3, 0}, '{0, 0, 0, 0}, '{3, 1}));
      round_two.push_back(make_case(high_sets[3], '{1, 2, 3, 2}, '{0, 0, 0, 0}, '{3, 1, 6}));
      round_two.push_back(make_case(high_sets[4], '{3, 1, 2, 2}, '{0, 0, 0, 1}, '{1, 2}));
      round_two.push_back(make_case(high_sets[5], '{2, 2, 2, 2}, '{0, 0, 0, 0}, '{0, 2, 7, 3, 2}));

      pool = make_background(300, 8'hff, 50);
      make_stim(pool);
      start();

      // class 2 flushed first, so that the marks of the classes differ both ways
      write_expect(TB_FLUSH, 2);
      wait_flush_done();

      fill(round_one);
      confirm(round_one, "before the flush of class 1");
      flush_round(round_one, 1);
      wait_flush_done();
      command_full(TB_OP_LOOKUP, round_one[1].sig[0], round_one[1].cls[0], 0, 0, 0, status);
      check(!status[2], "pinned flow of the flushed class lost");

      // class 2 again: its ways now carry mark 1, class 1 ways mark 1, class 3 ways mark 0
      fill(round_two);
      confirm(round_two, "before the flush of class 2");
      flush_round(round_two, 2);
      wait_flush_done();
      wait_cycles(500);
      final_checks();
    endtask
  endclass

  // flush under a descriptor in every cycle: progress through forced slots only
  class test_flush_saturated extends review_test;
    function new();
      super.new("review_flush_saturated");
    endfunction

    virtual function longint unsigned budget();
      return 190_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] status;
      bit                      err;
      longint unsigned         w;
      longint unsigned         marker;
      longint unsigned         fall;
      longint unsigned         last_busy;
      longint unsigned         forced_before;
      longint unsigned         offered_before;
      longint unsigned         accepted_before;
      longint unsigned         forced;
      longint unsigned         n_cmd;
      real                     ratio;
      int                      id;

      pool = new(seed);
      pool.add_random_flows(400);
      pool.len_min = 64;
      pool.len_max = 1500;
      make_stim(pool);
      start();
      wait_cycles(2000);
      expect_no_forced("full load before the flush");

      forced_before = env.n_forced;
      offered_before = env.n_offer_cycles;
      accepted_before = env.n_offer_accepted;
      write_expect(TB_FLUSH, 3);
      w = env.tcycle;
      wait_cycles(TB_SLOT_WAIT + 4);
      marker = env.model.fl_marker;
      check(marker == w + TB_SLOT_WAIT && forced_at(marker), $sformatf(
            "flush marker written in %0d started in %0d", w, marker));

      // two commands and a refused flush while the sweep runs
      wait_cycles(30_000);
      command_full(TB_OP_LOOKUP, pool.sigs[0], pool.classes[0], 0, 0, 0, status);
      apb_write(TB_FLUSH, 4, err);
      check(err, $sformatf("second flush accepted after %0d forced slots, before the sweep could end",
                           env.n_forced - forced_before));
      wait_cycles(30_000);
      command_full(TB_OP_INSTALL, pool.sigs[1], pool.classes[1], 4'd2, 0, 0, status);
      n_cmd = 2;

      // FLUSH_BUSY sampled back to back near the bound
      wait_until(marker + 32 * 4096 - 6000);
      last_busy = 0;
      fall = 0;
      while (fall == 0 && env.tcycle < marker + 32 * 4096 + 2000) begin
        id = env.apb_post(0, TB_STATUS, 0);
        apb_wait(id, err, status);
        if (status[3]) last_busy = env.apb_rsp[id].complete_cycle - 1;
        else fall = env.apb_rsp[id].complete_cycle - 1;
      end
      forced = env.n_forced - forced_before;
      ratio = real'(env.n_offer_accepted - accepted_before) / real'(env.n_offer_cycles - offered_before);
      $display("flush sweep: marker %0d, FLUSH_BUSY high in %0d, low in %0d (%0d cycles after the marker)",
               marker, last_busy, fall, fall - marker);
      $display("flush sweep: %0d forced slots (marker, %0d commands, visits), acceptance %.5f",
               forced, n_cmd, ratio);
      check(fall != 0 && fall <= marker + 32 * 4096 + n_cmd + 16, $sformatf(
            "FLUSH_BUSY still high %0d cycles after the marker", env.tcycle - marker));
      check(last_busy > marker + 16 * 4096, "sweep ended too early for a descriptor in every cycle");
      check(forced == 1 + n_cmd + 4096, $sformatf(
            "%0d forced slots for a marker, %0d commands and 4096 visits", forced, n_cmd));
      check(ratio >= 31.0 / 32.0 - 0.001, $sformatf("acceptance %.5f below 31/32", ratio));

      // the next flush is accepted at once
      apb_write(TB_FLUSH, 5, err);
      check(!err, "flush refused after FLUSH_BUSY fell");
      pool.load = 50;
      wait_flush_done();
      wait_cycles(500);
      final_checks();
    endtask
  endclass

  // pinned flows idle far past AGE_LIMIT, unpinned, and back in the next window
  class test_unpin_aging extends review_test;
    localparam bit [2:0] C = 3'd6;

    bit fast;

    function new(string test_name, bit fast_scrub);
      super.new(test_name);
      fast = fast_scrub;
    endfunction

    virtual function longint unsigned budget();
      return 470_000;
    endfunction

    task burst(bit [63:0] sig, bit [2:0] cls);
      longint unsigned t;
      t = env.tcycle + 60;
      for (int i = 0; i < 12; i++) stim.at(t, sig, cls, 14'(env.rng.range(900, 1100)));
    endtask

    // burst in window w; returns the verdicts
    task send_in(longint unsigned w, bit [63:0] sig, bit [2:0] cls, ref review_verdict_t found[$]);
      longint unsigned from;
      wait_window(w);
      wait_cycles(200);
      from = env.tcycle;
      burst(sig, cls);
      wait_verdicts(from + 120);
      verdicts_of(sig, cls, from, env.tcycle, found);
      check(found.size() == 12 && window_of(found[0].acc) == w && window_of(found[$].acc) == w,
            $sformatf("burst not accepted within window %0d", w));
    endtask

    task unpin_in(longint unsigned w, bit [63:0] sig, bit [2:0] cls);
      bit [31:0] status;
      wait_window(w);
      wait_cycles(1000);
      command_full(TB_OP_UNPIN, sig, cls, 0, 0, 0, status);
      check(!status[2] && status[3] && window_of(command_start()) == w, $sformatf(
            "unpin in window %0d: status 0x%08h", w, status));
    endtask

    function void expect_own_way(review_verdict_t found[$], bit [13:0] flow, string what);
      int drops;
      foreach (found[i]) begin
        check(!found[i].shared && found[i].flow == flow, $sformatf(
              "%s: verdict on flow %0h shared %0b, installed as %0h", what, found[i].flow,
              found[i].shared, flow));
        if (!found[i].admit) drops++;
      end
      check(drops == 0, $sformatf("%s: %0d drops within the allotment of profile 5", what, drops));
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] sigs [$];
      bit               [11:0] sets [4];
      bit               [13:0] flows[4];
      bit               [31:0] status;
      review_verdict_t         found[$];
      int                      drops;

      foreach (sets[i]) begin
        sets[i] = reserve_set();
        sigs_in_set(TB_KEY_RESET, sets[i], 1, sigs);
      end
      pool = make_background(300, 8'h3f, 15);
      make_stim(pool);

      // age limit 4, a share of 1,024 bytes per window at weight 1 and 65,536 with profile 5
      wait_t0();
      write_expect(TB_AGE_LIMIT, 4);
      if (fast) write_expect(TB_SCRUB_CFG, 4);
      write_expect(prof_reg(5, 0), 32'h4000);
      start(14, 0, 24'h00_2000);
      wait_until(TB_INIT_DELAY + TB_INIT_VISITS + 100);

      // four pinned flows with profile 5, each sending once in window 1
      wait_window(1);
      wait_cycles(200);
      foreach (sigs[i]) begin
        command(TB_OP_INSTALL, sigs[i], C, 4'd5, 1, 0, status);
        check(!status[2], "install failed");
        flows[i] = status[29:16];
      end
      foreach (sigs[i]) begin
        send_in(1, sigs[i], C, found);
        expect_own_way(found, flows[i], "window 1");
      end

      // flows 0, 2 and 3 unpinned in window 9, flow 1 in window 22 after a scrub pass at epoch 16
      unpin_in(9, sigs[0], C);
      command_full(TB_OP_UNPIN, sigs[2], C, 0, 0, 0, status);
      command_full(TB_OP_UNPIN, sigs[3], C, 0, 0, 0, status);
      send_in(10, sigs[0], C, found);
      expect_own_way(found, flows[0], "flow 0 in the window after its unpin");

      // three windows after the unpin it still hits, four windows after it has aged out
      send_in(12, sigs[3], C, found);
      expect_own_way(found, flows[3], "flow 3 three windows after its unpin");
      send_in(13, sigs[2], C, found);
      drops = 0;
      foreach (found[i]) if (!found[i].admit) drops++;
      check(drops > 0, "flow 2 kept its profile four windows after its unpin");

      // only the fast setting starts a pass, at the boundary into epoch 16
      wait_window(16);
      wait_cycles(100);
      read_reg(TB_STATUS, status);
      check(status[4] == fast, $sformatf("SCRUB_ACTIVE %0b early in window 16", status[4]));

      unpin_in(22, sigs[1], C);
      send_in(23, sigs[1], C, found);
      expect_own_way(found, flows[1], "flow 1 in the window after its unpin");
      command_full(TB_OP_LOOKUP, sigs[1], C, 0, 0, 0, status);
      command_full(TB_OP_LOOKUP, sigs[0], C, 0, 0, 0, status);
      final_checks();
    endtask
  endclass

  // descriptors and accesses in the first cycle after reset and after each init sweep
  class test_first_cycle extends review_test;
    function new();
      super.new("review_first_cycle");
    endfunction

    virtual function longint unsigned budget();
      return 80_000;
    endfunction

    // returns after the tick of cycle T0-3, so that an access posted now has its setup in T0-1
    task wait_t0_minus3();
      while (!(env.in_reset && env.drv.rst_n && !env.rst_history[0])) tick();
    endtask

    task expect_first(longint unsigned from, longint unsigned t, string what);
      longint first;
      first = first_accept_from(from);
      check(first == longint'(t), $sformatf(
            "%s: first descriptor accepted in %0d, expected %0d", what, first, t));
    endtask

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] data;
      bit                      err;
      int                      id_t0;
      int                      id_busy;
      int                      id_first;
      longint unsigned         w;
      longint unsigned         sweep_end;

      pool = new(seed);
      pool.add_random_flows(300);
      make_stim(pool);
      stim.background_on = 0;

      // power-on: a descriptor offered from T0 and a seed write whose access cycle is T0
      stim.at_t0(64'h0000_0000_dead_beef, 3'd2, 14'd700);
      wait_t0_minus3();
      id_t0 = env.apb_post(1, TB_LFSR_SEED, 32'h0000_1234);
      wait_t0();
      check(env.desc_pending && env.drv.desc_sig == 64'h0000_0000_dead_beef, "descriptor not offered in T0");
      id_busy = env.apb_post(0, TB_STATUS, 0, 4'hf, TB_INIT_VISITS - 4);
      id_first = env.apb_post(0, TB_STATUS, 0, 4'hf, TB_INIT_VISITS - 1);
      apb_wait(id_t0, err, data);
      check(!err && env.apb_rsp[id_t0].complete_cycle == 1, $sformatf(
            "seed write in T0 completed in %0d, pslverr %0b", env.apb_rsp[id_t0].complete_cycle, err));
      apb_wait(id_busy, err, data);
      check(data[0], "INIT_BUSY low in the last cycles of the sweep");
      apb_wait(id_first, err, data);
      check(!data[0], "INIT_BUSY high in the first cycle after the sweep");
      stim.background_on = 1;
      wait_verdicts(TB_INIT_VISITS + 10);
      check(env.first_accept == TB_INIT_VISITS, $sformatf(
            "power-on: first descriptor accepted in %0d", env.first_accept));
      expect_first(0, TB_INIT_VISITS, "power-on");
      wait_cycles(2000);

      // reset in mid-traffic: a command written in T0 goes ahead of the descriptor offered from T0
      env.sink.set_random(70);
      wait_cycles(2000);
      env.sink.mode = RDY_ALWAYS;
      stim.background_on = 0;
      reset_pulse(3);
      wait_t0_minus3();
      env.desc_pending = 0;
      stim.at_t0(64'h0000_0000_0bad_f00d, 3'd6, 14'd1200);
      id_t0 = env.apb_post(1, TB_CMD_CTRL, {29'b0, TB_OP_INSTALL});
      wait_t0();
      check(env.desc_pending && env.drv.desc_sig == 64'h0000_0000_0bad_f00d, "descriptor not offered in T0");
      stim.log.delete();
      env.forced_cycles.delete();
      id_first = env.apb_post(0, TB_STATUS, 0, 4'hf, TB_INIT_VISITS - 1);
      apb_wait(id_t0, err, data);
      check(!err && env.apb_rsp[id_t0].complete_cycle == 1, "install written in T0 not completed in T0+1");
      apb_wait(id_first, err, data);
      check(!data[0] && data[2], $sformatf("STATUS 0x%08h in the first cycle after the sweep", data));
      stim.background_on = 1;
      wait_verdicts(TB_INIT_VISITS + 10);
      check(forced_at(TB_INIT_VISITS), "no command slot straight after the sweep");
      expect_first(0, TB_INIT_VISITS + 1, "command written in T0");
      wait_command(data);
      check(data[1] && !data[2] && data[29:16] == {2'd0, set_of(TB_KEY_RESET, 0)}, $sformatf(
            "install of signature 0 written in T0: status 0x%08h", data));
      command_results();
      wait_cycles(1000);

      // reset with nothing offered: a descriptor first offered and a flush written as desc_ready rises
      stim.background_on = 0;
      reset_pulse(1);
      wait_t0();
      stim.log.delete();
      env.forced_cycles.delete();
      stim.at(TB_INIT_VISITS, 64'h1111_2222_3333_4444, 3'd1, 14'd64);
      id_first = post_write_at(TB_INIT_VISITS + 1, TB_FLUSH, 32'd1);
      wait_until(TB_INIT_VISITS - 1);
      stim.background_on = 1;
      apb_wait(id_first, err, data);
      check(!err, "FLUSH written in the first cycle after the sweep refused");
      wait_verdicts(TB_INIT_VISITS + TB_SLOT_WAIT + 10);
      expect_first(0, TB_INIT_VISITS, "descriptor first offered after the sweep");
      check(env.model.fl_marker == TB_INIT_VISITS + 1 + TB_SLOT_WAIT &&
                forced_at(TB_INIT_VISITS + 1 + TB_SLOT_WAIT) &&
                forced_in(TB_INIT_VISITS, TB_INIT_VISITS + TB_SLOT_WAIT) == 0, $sformatf(
            "flush marker written in %0d under full load started in %0d", TB_INIT_VISITS + 1,
            env.model.fl_marker));
      stim.background.load = 50;
      wait_flush_done();

      // hash key write under full load: nothing accepted until the sweep it starts has ended
      stim.background.load = 100;
      wait_cycles(500);
      write_expect(TB_HASH_KEY_LO, 32'h0bad_cafe);
      w = env.tcycle;
      sweep_end = w + TB_INIT_DELAY + TB_INIT_VISITS - 1;
      id_busy = env.apb_post(0, TB_STATUS, 0, 4'hf, longint'(sweep_end) - 3);
      id_first = env.apb_post(0, TB_STATUS, 0, 4'hf, longint'(sweep_end));
      apb_wait(id_busy, err, data);
      check(data[0], "INIT_BUSY low before the end of the key sweep");
      apb_wait(id_first, err, data);
      check(!data[0], "INIT_BUSY high in the first cycle after the key sweep");
      wait_verdicts(sweep_end + 10);
      check(accepted_in(w), "no descriptor accepted in the completion cycle of the key write");
      expect_first(w + 1, sweep_end + 1, "key sweep");
      wait_cycles(1000);
      final_checks();
    endtask
  endclass

  // a flow evicted by delete, install, flush marker or aging while its descriptors are in S1..S8
  class test_evict_in_flight extends review_test;
    localparam longint unsigned AGE = 4;

    bit [11:0] route_sets[$];

    function new();
      super.new("review_evict_in_flight");
    endfunction

    virtual function longint unsigned budget();
      return 230_000;
    endfunction

    // descriptors of one flow in every cycle up to the gap at s, then the pattern after it
    function void stream_to(longint unsigned s, bit [63:0] sig, bit [2:0] cls, int n);
      for (int i = n; i >= 1; i--) stim.at(s - 64'(i), sig, cls, 14'(env.rng.range(100, 400)));
    endfunction

    function void in_flight(longint unsigned s, bit [63:0] sig, bit [2:0] cls, string what);
      review_verdict_t found[$];
      verdicts_of(sig, cls, s - 8, s - 1, found);
      check(found.size() == 8, $sformatf("%s: %0d descriptors of the flow in S1..S8 at %0d", what,
                                         found.size(), s));
      check(!accepted_in(s), $sformatf("%s: descriptor accepted in the gap at %0d", what, s));
    endfunction

    task delete_route(bit alternate);
      bit              [63:0] sigs [$];
      bit              [11:0] set;
      bit              [31:0] status;
      review_verdict_t        found[$];
      longint unsigned        s;
      string                  what;
      what = alternate ? "delete, alternating flows" : "delete";
      set = route_sets.pop_front();
      sigs_in_set(TB_KEY_RESET, set, 2, sigs);
      command_args(sigs[0], 3'd2);

      // in the alternating case the flow is in S1, S3, S5 and S7 and its neighbour in the others
      s = env.tcycle + 200;
      for (int i = 12; i >= 1; i--)
      stim.at(s - 64'(i), (alternate && i % 2 == 0) ? sigs[1] : sigs[0], 3'd2,
              14'(env.rng.range(100, 400)));
      for (int i = 1; i <= 8; i++)
      stim.at(s + 64'(i), (i % 3 == 2) ? sigs[1] : sigs[0], 3'd2, 14'(env.rng.range(100, 400)));
      command_at(s - 4, TB_OP_DELETE, status);
      check(command_start() == s && !status[2] && status[3], $sformatf(
            "%s: started in %0d, status 0x%08h", what, command_start(), status));
      wait_verdicts(s + 10);
      if (alternate) begin
        verdicts_of(sigs[0], 3'd2, s - 8, s - 1, found);
        check(found.size() == 4 && !accepted_in(s), $sformatf("%s: flow not in flight", what));
      end else begin
        in_flight(s, sigs[0], 3'd2, what);
      end
      verdicts_of(sigs[0], 3'd2, s + 1, s + 10, found);
      check(found.size() != 0, $sformatf("%s: flow not sent after the delete", what));
      command_full(TB_OP_LOOKUP, sigs[0], 3'd2, 0, 0, 0, status);
      command_full(TB_OP_LOOKUP, sigs[1], 3'd2, 0, 0, 0, status);
    endtask

    task install_route();
      bit              [63:0] sigs [$];
      bit              [11:0] set;
      bit              [31:0] status;
      review_verdict_t        found[$];
      longint unsigned        s;
      longint unsigned        t;
      set = route_sets.pop_front();
      sigs_in_set(TB_KEY_RESET, set, 5, sigs);

      // four live unpinned flows, way 0 first
      t = env.tcycle + 60;
      for (int w = 0; w < 4; w++) stim.at(t, sigs[w], 3'd4, 14'd300);
      wait_until(t + 10);
      command_args(sigs[4], 3'd4, 4'd3);

      // the flow of way 0 in every cycle, then it and its replacement alternating
      s = env.tcycle + 200;
      stream_to(s, sigs[0], 3'd4, 12);
      for (int i = 1; i <= 8; i++) stim.at(s + 64'(i), sigs[(i % 2 == 1) ? 0 : 4], 3'd4, 14'd250);
      command_at(s - 4, TB_OP_INSTALL, status);
      check(command_start() == s && !status[2] && !status[3] && status[29:16] == {2'd0, set},
            $sformatf("install evicting way 0: started in %0d, status 0x%08h", command_start(), status));
      command_results();
      wait_verdicts(s + 10);
      in_flight(s, sigs[0], 3'd4, "install");
      verdicts_of(sigs[0], 3'd4, s + 1, s + 10, found);
      foreach (found[i]) check(found[i].shared, "evicted flow not charged to its shared entry");
      verdicts_of(sigs[4], 3'd4, s + 1, s + 10, found);
      foreach (found[i])
      check(!found[i].shared && found[i].flow == {2'd0, set}, "installed flow not in way 0");
      command_full(TB_OP_LOOKUP, sigs[4], 3'd4, 0, 0, 0, status);
      command_full(TB_OP_LOOKUP, sigs[0], 3'd4, 0, 0, 0, status);
    endtask

    // a flow in its own way, or charged to the shared entry behind four pinned flows of another class
    task flush_route(bit overflow);
      bit              [63:0] sigs [$];
      bit              [11:0] set;
      bit              [31:0] status;
      review_verdict_t        found[$];
      longint unsigned        s;
      bit                     err;
      string                  what;
      what = overflow ? "flush of a shared flow" : "flush";
      set = route_sets.pop_front();
      sigs_in_set(TB_KEY_RESET, set, 5, sigs);
      if (overflow) for (int w = 0; w < 4; w++) command(TB_OP_INSTALL, sigs[w+1], 3'd5, 0, 1, 0, status);

      s = env.tcycle + 200;
      stream_to(s, sigs[0], 3'd6, 12);
      for (int i = 1; i <= 8; i++) stim.at(s + 64'(i), sigs[0], 3'd6, 14'(env.rng.range(100, 400)));
      write_at(s - 4, TB_FLUSH, 6, err);
      check(!err, "FLUSH refused");
      wait_verdicts(s + 10);
      check(env.model.fl_marker == s, $sformatf("%s: marker started in %0d, not %0d", what,
                                                env.model.fl_marker, s));
      in_flight(s, sigs[0], 3'd6, what);
      verdicts_of(sigs[0], 3'd6, s - 8, s + 8, found);
      foreach (found[i])
      check(found[i].shared == overflow, $sformatf("%s: verdict shared %0b", what, found[i].shared));
      command_full(TB_OP_LOOKUP, sigs[0], 3'd6, 0, 0, 0, status);
      check(overflow ? status[2] : !status[2], $sformatf("%s: look up status 0x%08h", what, status));
      wait_flush_done();
    endtask

    virtual task body();
      bit              [63:0] age_sigs[4][$];
      bit              [11:0] age_sets[4];
      bit              [31:0] status;
      brc_afd_stim_pool       pool;
      review_verdict_t        found   [$];
      longint unsigned        b;
      longint unsigned        w0;

      foreach (age_sets[g]) begin
        age_sets[g] = reserve_set();
        sigs_in_set(TB_KEY_RESET, age_sets[g], 5, age_sigs[g]);
      end
      for (int i = 0; i < 5; i++) route_sets.push_back(reserve_set());
      pool = make_background(300, 8'hff, 40);
      make_stim(pool);

      // small share so that counts show in the verdicts; profile 3 of weight 8
      wait_t0();
      write_expect(TB_AGE_LIMIT, 32'(AGE));
      write_expect(prof_reg(3, 0), 32'h0800);
      start(14, 0, 24'h00_2000);
      wait_until(TB_INIT_DELAY + TB_INIT_VISITS + 100);
      wait_window(1);

      delete_route(0);
      delete_route(1);
      install_route();
      flush_route(0);
      flush_route(1);

      // aging: sets 0 to 3 filled in window w0, the flows of way 0 last sent in its final cycles
      w0 = window_index() + 1;
      wait_window(w0);
      wait_cycles(100);
      for (int g = 0; g < 4; g++) begin
        command(TB_OP_INSTALL, age_sigs[g][0], 3'd3, 4'd3, 0, 0, status);
        check(!status[2] && status[29:16] == {2'd0, age_sets[g]}, "install of an aging flow failed");
        if (g < 2) for (int w = 1; w < 4; w++) stim.at(env.tcycle + 40, age_sigs[g][w], 3'd3, 14'd500);
      end
      b = env.next_boundary();
      for (int i = 11; i >= 0; i--) stim.at(b - 64'(i), age_sigs[i%3][0], 3'd3, 14'd300);

      // one window before the return: the other ways refreshed, set 3 sent up to the boundary
      wait_window(w0 + AGE - 1);
      wait_cycles(100);
      for (int g = 0; g < 2; g++)
      for (int w = 1; w < 4; w++) stim.at(env.tcycle + 40, age_sigs[g][w], 3'd3, 14'd500);
      wait_cycles(200);
      b = env.next_boundary();
      for (int i = 3; i >= 0; i--) stim.at(b - 64'(i), age_sigs[3][0], 3'd3, 14'd300);

      // back to back from the first cycle of window w0 + AGE: set 0 old flow first, set 1 new flow
      // first, set 2 the old flow alone, set 3 a flow that never aged
      for (int i = 1; i <= 6; i++) stim.at(b + 64'(i), age_sigs[0][(i % 2 == 1) ? 0 : 4], 3'd3, 14'd300);
      for (int i = 7; i <= 12; i++) stim.at(b + 64'(i), age_sigs[1][(i % 2 == 1) ? 4 : 0], 3'd3, 14'd300);
      for (int i = 13; i <= 18; i++) stim.at(b + 64'(i), age_sigs[2][0], 3'd3, 14'd300);
      for (int i = 19; i <= 24; i++) stim.at(b + 64'(i), age_sigs[3][0], 3'd3, 14'd300);
      wait_verdicts(b + 30);

      for (int i = 1; i <= 24; i++)
      check(accepted_in(b + 64'(i)), $sformatf("return not back to back: nothing accepted in %0d", b + 64'(i)));
      check(window_of(b + 1) == w0 + AGE, "return not in window w0 + AGE");
      for (int g = 0; g < 3; g++) begin
        verdicts_of(age_sigs[g][0], 3'd3, 0, b, found);
        check(found.size() == 4 && found[$].acc + 2 >= env.boundaries[w0] && window_of(found[$].acc) == w0,
              $sformatf("aging set %0d: last descriptor before the return not in the final cycles of window %0d",
                        g, w0));
      end
      verdicts_of(age_sigs[0][0], 3'd3, b + 1, b + 6, found);
      foreach (found[i])
      check(!found[i].shared && found[i].flow == {2'd0, age_sets[0]}, "aged flow not back in its way");
      verdicts_of(age_sigs[0][4], 3'd3, b + 1, b + 6, found);
      foreach (found[i]) check(found[i].shared, "new flow found a free way behind the returning flow");
      verdicts_of(age_sigs[1][4], 3'd3, b + 7, b + 12, found);
      foreach (found[i])
      check(!found[i].shared && found[i].flow == {2'd0, age_sets[1]}, "new flow did not take the aged way");
      verdicts_of(age_sigs[1][0], 3'd3, b + 7, b + 12, found);
      foreach (found[i]) check(found[i].shared, "aged flow hit its old way after it was replaced");
      verdicts_of(age_sigs[3][0], 3'd3, b - 3, b + 24, found);
      foreach (found[i])
      check(found.size() == 10 && !found[i].shared && found[i].flow == {2'd0, age_sets[3]},
            "flow sent across the boundary lost its way");
      for (int g = 0; g < 4; g++) command_full(TB_OP_LOOKUP, age_sigs[g][0], 3'd3, 0, 0, 0, status);
      command_full(TB_OP_LOOKUP, age_sigs[1][4], 3'd3, 0, 0, 0, status);
      final_checks();
    endtask
  endclass

  // back-to-back flushes under a descriptor in every cycle while scrub passes turn late, and two
  // flows idle for a whole epoch horizon
  class test_scrub_flush extends review_test;
    localparam bit [2:0] C_FLUSH = 3'd1;
    localparam bit [2:0] C_IDLE = 3'd6;
    localparam int unsigned SCRUB_P = 4;
    localparam longint unsigned LATE_BOUND = 12 * 4104;

    longint unsigned pass_high[int];
    longint unsigned pass_low [int];
    longint unsigned pass_seen[int];
    int              passes_checked;

    function new();
      super.new("review_scrub_flush");
    endfunction

    virtual function longint unsigned budget();
      return 1_300_000;
    endfunction

    // a pass starts at the boundary into every epoch that is a multiple of 2^p
    function void note_status(longint unsigned e, bit active);
      longint unsigned w;
      int pass;
      w = window_of(e);
      if (w < (1 << SCRUB_P)) return;
      pass = int'(w >> SCRUB_P);
      if (active) begin
        if (!pass_seen.exists(pass)) pass_seen[pass] = e;
        pass_high[pass] = e;
        if (pass_low.exists(pass)) pass_low.delete(pass);
      end else if (pass_high.exists(pass) && !pass_low.exists(pass)) begin
        pass_low[pass] = e;
      end
    endfunction

    // checked once the bound of the next pass has passed, with margin for the polling interval
    function void check_passes();
      int pass;
      int late_window;
      longint unsigned late;
      pass = passes_checked + 1;
      late_window = (pass << SCRUB_P) + (1 << (SCRUB_P - 2));
      if (window_index() < 64'(late_window)) return;
      late = env.boundaries[late_window-1] + 1;
      if (env.tcycle < late + LATE_BOUND + 64) return;
      passes_checked = pass;
      if (!pass_seen.exists(pass)) begin
        fail($sformatf("scrub pass %0d never seen active", pass));
        return;
      end
      $display("scrub_flush: pass %0d active from %0d, late from %0d, last seen active %0d, low %0d",
               pass, pass_seen[pass], late, pass_high[pass], pass_low.exists(pass) ? pass_low[pass] : 0);
      check(pass_low.exists(pass) && pass_high[pass] <= late + LATE_BOUND, $sformatf(
            "scrub pass %0d late from %0d still active in %0d", pass, late, pass_high[pass]));
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] sigs     [$];
      bit               [31:0] status;
      review_verdict_t         found    [$];
      bit                      err;
      int                      id;
      int unsigned             horizon;
      longint unsigned         send_at;
      int unsigned             n_flush;
      int unsigned             n_refused;
      bit                      sent_again;

      horizon = 1 << TB_EPOCH_W;
      if (TB_EPOCH_W > 8) begin
        fail("review_scrub_flush needs a build with a short epoch");
        return;
      end

      // the idle flows sit in high sets, far from the start of a pass
      reserved.push_back(12'd2050);
      reserved.push_back(12'd4090);
      foreach (reserved[i]) sigs_in_set(TB_KEY_RESET, reserved[i], 1, sigs);
      pool = make_background(400, 8'h3f, 100);
      make_stim(pool);

      // a share of 1,024 bytes per window, so a count carried over from window 1 drops
      wait_t0();
      write_expect(TB_SCRUB_CFG, SCRUB_P);
      start(14, 0, 24'h00_2000);

      wait_window(1);
      wait_cycles(200);
      send_at = env.tcycle + 60;
      foreach (sigs[i]) for (int n = 0; n < 40; n++) stim.at(send_at, sigs[i], C_IDLE, 14'd16000);

      // FLUSH written again as soon as the last one is accepted, STATUS read in between
      wait_window(2);
      while (window_index() < 64'(horizon) + 3) begin
        apb_write(TB_FLUSH, 32'(C_FLUSH), err);
        if (err) n_refused++;
        else n_flush++;
        id = env.apb_post(0, TB_STATUS, 0);
        apb_wait(id, err, status);
        note_status(env.apb_rsp[id].complete_cycle - 1, status[4]);
        check_passes();
        if (!sent_again && window_index() >= 64'(horizon) + 1) begin
          send_at = env.tcycle + 60;
          foreach (sigs[i]) for (int n = 0; n < 12; n++) stim.at(send_at, sigs[i], C_IDLE, 14'd64);
          sent_again = 1;
        end
      end
      foreach (sigs[i]) begin
        verdicts_of(sigs[i], C_IDLE, send_at, env.tcycle, found);
        check(found.size() == 12, $sformatf("%0d verdicts of idle flow %0d after the horizon",
                                            found.size(), i));
        command_full(TB_OP_LOOKUP, sigs[i], C_IDLE, 0, 0, 0, status);
      end

      // every pass that turned late in the run was checked
      $display("scrub_flush: %0d flushes accepted, %0d refused", n_flush, n_refused);
      check(passes_checked == int'(horizon >> SCRUB_P) - 1, $sformatf(
            "%0d scrub passes checked", passes_checked));
      check(n_flush >= 4, $sformatf("only %0d flushes accepted", n_flush));
      final_checks();
    endtask
  endclass

  typedef struct {
    bit [63:0]       sig;
    bit [2:0]        cls;
    bit [13:0]       len;
    longint unsigned at;
    bit              hold;
    bit              exact;
  } planned_t;

  // descriptors planned for given cycles and cycles held free, ahead of the background pool; a
  // planned descriptor that meets desc_ready low delays the ones behind it
  class stim_planned extends stim_review;
    planned_t plan[$];
    planned_t sent[$];

    function new(brc_afd_env test_env);
      super.new(test_env);
    endfunction

    function void put(planned_t item);
      int i;
      i = plan.size();
      while (i > 0 && plan[i-1].at > item.at) i--;
      plan.insert(i, item);
    endfunction

    function void send(longint unsigned t, bit [63:0] sig, bit [2:0] cls, bit [13:0] len, bit exact = 1);
      planned_t item;
      item.sig = sig;
      item.cls = cls;
      item.len = len;
      item.at = t;
      item.hold = 0;
      item.exact = exact;
      put(item);
    endfunction

    function void hold(longint unsigned t);
      planned_t item;
      item = '{default: 0};
      item.at = t;
      item.hold = 1;
      put(item);
    endfunction

    function bit busy();
      return plan.size() != 0;
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      sig = '0;
      cls = '0;
      len = '0;
      if (!env.in_reset) begin
        while (plan.size() != 0 && plan[0].hold && plan[0].at < cycle) void'(plan.pop_front());
        if (plan.size() != 0 && plan[0].at <= cycle) begin
          planned_t item;
          item = plan.pop_front();
          if (item.hold) return 0;
          sig = item.sig;
          cls = item.cls;
          len = item.len;
          sent.push_back(item);
          return 1;
        end
      end
      return super.next(cycle, sig, cls, len);
    endfunction
  endclass

  // one way as the read command reports it
  typedef struct {
    bit [13:0]   flow;
    bit          hit;
    bit [51:0]   tag;
    bit          valid;
    bit          pinned;
    bit          mark;
    bit          live;
    bit [2:0]    cls;
    bit [3:0]    prof;
    int unsigned epoch;
    bit [27:0]   ct;
    bit [27:0]   cprev;
  } way_t;

  // planned traffic, table reads and the count invariant worked from the logged verdicts
  virtual class table_test extends review_test;
    stim_planned plan;

    function new(string test_name);
      super.new(test_name);
    endfunction

    // the commit of start() is carried out at the end of the first window, 2^16 cycles after reset
    task committed();
      while (env.gen == 0) tick();
      wait_cycles(TB_LATENCY + 2);
    endtask

    // planned descriptors and held cycles ahead of the pool
    virtual function void make_stim(brc_afd_stim_pool pool);
      plan = new(env);
      plan.background = pool;
      stim = plan;
      set_stim(plan);
    endfunction

    function bit [51:0] tag_of(bit [63:0] key, bit [63:0] sig);
      bit [11:0] set;
      bit [51:0] tag;
      afd_hash(sig, key, set, tag);
      return tag;
    endfunction

    function bit [13:0] length();
      return 14'(env.rng.range(64, 1500));
    endfunction

    // a descriptor of a background flow in cycle t
    function void send_background(longint unsigned t, bit exact = 1);
      int k;
      k = int'(env.rng.below(plan.background.sigs.size()));
      plan.send(t, plan.background.sigs[k], plan.background.classes[k], length(), exact);
    endfunction

    // a descriptor of another set (mode 0), an idle cycle (mode 1) or either at random
    function void fill(longint unsigned t, int mode);
      if (mode == 1 || (mode == 2 && env.rng.chance(30))) plan.hold(t);
      else send_background(t);
    endfunction

    function int unsigned epoch_of(longint unsigned window);
      return int'(window % (64'd1 << TB_EPOCH_W));
    endfunction

    task read_way(bit [13:0] index, output way_t way);
      bit [31:0] status;
      bit [31:0] data[5];
      command(TB_OP_READ, 64'd0, 3'd0, 4'd0, 1'b0, index, status);
      check(status[1] && !status[2] && status[29:16] == index, $sformatf(
            "read of way %0h: status 0x%08h", index, status));
      for (int i = 0; i < 5; i++) read_reg(TB_CMD_RES_TAG_LO + 12'(4 * i), data[i]);
      way.flow = status[29:16];
      way.hit = status[3];
      way.tag = {data[1][19:0], data[0]};
      way.valid = data[2][0];
      way.pinned = data[2][1];
      way.mark = data[2][2];
      way.live = data[2][3];
      way.cls = data[2][6:4];
      way.prof = data[2][11:8];
      way.epoch = int'(data[2][31:16]) & ((1 << TB_EPOCH_W) - 1);
      way.ct = data[3][27:0];
      way.cprev = data[4][27:0];
    endtask

    // every field of every way of a set zero, as an init visit leaves it
    task expect_cleared(bit [11:0] set, string what);
      way_t way;
      for (int w = 0; w < 4; w++) begin
        read_way({2'(w), set}, way);
        check(!way.valid && !way.pinned && !way.mark && !way.live && way.cls == 0 && way.prof == 0 &&
              way.tag == 0 && way.epoch == 0 && way.ct == 0 && way.cprev == 0, $sformatf(
              "%s: way %0d of set %0d not cleared: valid %0b tag %h class %0d epoch %0d ct %0d cprev %0d",
              what, w, set, way.valid, way.tag, way.cls, way.epoch, way.ct, way.cprev));
      end
    endtask

    function void count_roll(longint unsigned window, bit [13:0] len, inout longint unsigned epoch,
                             inout bit [27:0] ct, inout bit [27:0] cprev);
      if (window == epoch) ct = (29'(ct) + 29'(len) > 29'h0fff_ffff) ? 28'h0fff_ffff : ct + 28'(len);
      else if (window == epoch + 1) begin
        cprev = ct;
        ct = 28'(len);
      end else begin
        cprev = 0;
        ct = 28'(len);
      end
      epoch = window;
    endfunction

    // Counts of a flow that had no entry before cycle from, summed from its lengths logged up to cycle
    // at and rolled over to the window of at. Returns 0 unless every verdict went to one way of its own.
    function bit own_counts(bit [63:0] sig, bit [2:0] cls, longint unsigned from, longint unsigned at,
                            output bit [13:0] flow, output bit [27:0] ct, output bit [27:0] cprev);
      longint unsigned epoch;
      bit              first;
      bit              own;
      first = 1;
      own = 1;
      flow = 0;
      ct = 0;
      cprev = 0;
      epoch = 0;
      foreach (stim.log[i]) begin
        if (stim.log[i].sig != sig || stim.log[i].cls != cls || stim.log[i].acc < from ||
            stim.log[i].acc >= at)
          continue;
        if (stim.log[i].shared) own = 0;
        if (first) begin
          flow = stim.log[i].flow;
          ct = 28'(stim.log[i].len);
          cprev = 0;
          epoch = window_of(stim.log[i].acc);
          first = 0;
        end else begin
          if (stim.log[i].flow != flow) own = 0;
          count_roll(window_of(stim.log[i].acc), stim.log[i].len, epoch, ct, cprev);
        end
      end
      if (!first) count_roll(window_of(at), 14'd0, epoch, ct, cprev);
      return own && !first;
    endfunction

    // look up of a flow of its own way: hit, index, ct and cprev against its logged lengths
    task check_counts(bit [63:0] sig, bit [2:0] cls, longint unsigned from, string what,
                      output bit own);
      bit [31:0] status;
      bit [31:0] ct;
      bit [31:0] cprev;
      bit [13:0] flow;
      bit [27:0] exp_ct;
      bit [27:0] exp_cprev;
      command(TB_OP_LOOKUP, sig, cls, 0, 0, 0, status);
      read_reg(TB_CMD_RES_CT, ct);
      read_reg(TB_CMD_RES_CPREV, cprev);
      wait_cycles(TB_LATENCY + 2);
      own = own_counts(sig, cls, from, command_start(), flow, exp_ct, exp_cprev);
      if (!own) return;
      check(status[1] && !status[2] && status[3] && status[29:16] == flow, $sformatf(
            "%s: look up of %h class %0d: status 0x%08h, its verdicts on flow %0h", what, sig, cls,
            status, flow));
      check(ct[27:0] == exp_ct && cprev[27:0] == exp_cprev, $sformatf(
            "%s: flow %0h ct %0d cprev %0d, its logged lengths give ct %0d cprev %0d", what, flow,
            ct, cprev, exp_ct, exp_cprev));
    endtask

    // each flow of its own way live in exactly that way of the set, and nowhere else in it
    task check_ways(bit [63:0] key, bit [11:0] set, bit [63:0] sigs[$], bit [2:0] classes[$],
                    longint unsigned from, string what);
      way_t way[4];
      for (int w = 0; w < 4; w++) read_way({2'(w), set}, way[w]);
      wait_cycles(TB_LATENCY + 2);
      foreach (sigs[i]) begin
        bit [13:0] flow;
        bit [27:0] ct;
        bit [27:0] cprev;
        int        found;
        if (!own_counts(sigs[i], classes[i], from, env.tcycle, flow, ct, cprev)) continue;
        found = 0;
        for (int w = 0; w < 4; w++)
        if (way[w].live && way[w].tag == tag_of(key, sigs[i]) && way[w].cls == classes[i]) begin
          found++;
          check(flow == {2'(w), set}, $sformatf("%s: flow %h live in way %0d of set %0d, its verdicts on %0h",
                                                what, sigs[i], w, set, flow));
        end
        check(found == 1, $sformatf("%s: flow %h class %0d live in %0d ways of set %0d", what, sigs[i],
                                    classes[i], found, set));
      end
    endtask

    function void index_log(ref int at_index[longint unsigned]);
      at_index.delete();
      foreach (stim.log[i]) at_index[stim.log[i].acc] = i;
    endfunction

    // every exactly planned descriptor accepted in its own cycle
    function void check_planned(string what);
      int at_index[longint unsigned];
      int missed;
      index_log(at_index);
      foreach (plan.sent[i]) begin
        int k;
        if (!plan.sent[i].exact) continue;
        if (!at_index.exists(plan.sent[i].at)) begin
          missed++;
          continue;
        end
        k = at_index[plan.sent[i].at];
        if (stim.log[k].sig != plan.sent[i].sig || stim.log[k].cls != plan.sent[i].cls) missed++;
      end
      check(missed == 0, $sformatf("%s: %0d planned descriptors not accepted in their cycle", what, missed));
    endfunction
  endclass

  // The same flow at distances 1 to 6, with idle cycles or descriptors of other sets between, as a new
  // flow and as a hit, also across window boundaries, amid random traffic. The counts of every test flow
  // are summed from its logged lengths and compared with its look up.
  class test_flow_distance extends table_test;
    bit [11:0] sets     [$];
    int        per_set  [bit [11:0]];
    bit [63:0] flows    [$];
    bit [2:0]  flow_cls [$];
    bit [11:0] flow_set [$];

    function new();
      super.new("review_flow_distance");
    endfunction

    virtual function longint unsigned budget();
      return 260_000;
    endfunction

    function int new_flow();
      bit [11:0] set;
      bit [63:0] sig[$];
      do set = sets[env.rng.below(sets.size())]; while (per_set[set] >= 3);
      sigs_in_set(TB_KEY_RESET, set, 1, sig);
      flows.push_back(sig[0]);
      flow_cls.push_back(3'(env.rng.below(8)));
      flow_set.push_back(set);
      per_set[set]++;
      return flows.size() - 1;
    endfunction

    // flow x at t and t+d, and again d2 cycles later unless d2 is zero; returns the last cycle
    function longint unsigned pattern(longint unsigned t, int x, int d, int d2, int mode);
      longint unsigned at;
      at = t;
      plan.send(at, flows[x], flow_cls[x], length());
      for (int i = 1; i < d; i++) fill(at + 64'(i), mode);
      at += 64'(d);
      plan.send(at, flows[x], flow_cls[x], length());
      if (d2 != 0) begin
        for (int i = 1; i < d2; i++) fill(at + 64'(i), mode);
        at += 64'(d2);
        plan.send(at, flows[x], flow_cls[x], length());
      end
      return at;
    endfunction

    task check_flows(string what);
      bit own;
      foreach (flows[i]) begin
        check_counts(flows[i], flow_cls[i], 0, what, own);
        check(own, $sformatf("%s: flow %h class %0d not charged to one way of its own", what, flows[i],
                             flow_cls[i]));
      end
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      longint unsigned  last;
      int               straddles;

      for (int i = 0; i < 24; i++) begin
        bit [11:0] set;
        set = reserve_set();
        sets.push_back(set);
        per_set[set] = 0;
      end
      pool = make_background(1500, 8'hff, 60);
      make_stim(pool);

      // a share of 1,024 bytes per window, so that the counts decide verdicts
      wait_t0();
      start(14, 0, 24'h00_2000);
      committed();

      for (int round = 0; round < 6; round++) begin
        for (int d = 1; d <= 6; d++) begin
          for (int kind = 0; kind < 2; kind++) begin
            int              x;
            int              d2;
            longint unsigned t;
            x = (kind == 0 || flows.size() == 0) ? new_flow() : int'(env.rng.below(flows.size()));
            d2 = env.rng.chance(50) ? int'(env.rng.range(1, 6)) : 0;
            t = env.tcycle + 20 + 64'(env.rng.below(30));

            // one pattern per distance ends across a window boundary
            if (round == 1 && kind == d % 2) begin
              longint unsigned b;
              b = env.next_boundary();
              wait_until(b - 40);
              t = b + 1 - 64'(env.rng.range(1, d));
              straddles++;
            end
            // round 0 puts other sets between, round 1 idle cycles, later rounds either
            last = pattern(t, x, d, d2, (round < 2) ? round : 2);
            wait_until(last + 2);
          end
        end
        wait_verdicts(last);
        check_flows($sformatf("round %0d", round));
      end

      foreach (sets[i]) begin
        bit [63:0] in_set[$];
        bit [2:0]  in_cls[$];
        foreach (flows[k]) if (flow_set[k] == sets[i]) begin
          in_set.push_back(flows[k]);
          in_cls.push_back(flow_cls[k]);
        end
        check_ways(TB_KEY_RESET, sets[i], in_set, in_cls, 0, "after the last round");
      end
      check(straddles == 6, "patterns across a boundary not placed");
      check_planned("distance patterns");
      final_checks();
    endtask
  endclass

  // Flows of the sixteen sets of one location row, and of one set, at every distance from 1 to 6, in
  // dense traffic with table commands, after a hash key sweep and across an AGE_LIMIT sweep under
  // traffic. A second row that no traffic touches is read back cleared after each sweep.
  class test_location_row extends table_test;
    bit [63:0]        key;
    bit [7:0]         row;
    bit [7:0]         quiet_row;
    bit [63:0]        flows    [$];
    bit [2:0]         flow_cls [$];
    int               in_set   [16][$];
    bit [63:0]        commands [$];

    function new();
      super.new("review_location_row");
    endfunction

    virtual function longint unsigned budget();
      return 200_000;
    endfunction

    function bit [11:0] row_set(int slot);
      return {row, 4'(slot)};
    endfunction

    function int flow_in(int slot);
      return in_set[slot][env.rng.below(in_set[slot].size())];
    endfunction

    // two flows of one set or of two sets of the row, d cycles apart
    function longint unsigned pair(longint unsigned t, int d, bit same_set);
      int a;
      int b;
      int slot;
      int other;
      slot = int'(env.rng.below(16));
      a = flow_in(slot);
      if (same_set) begin
        do b = flow_in(slot); while (b == a);
      end else begin
        do other = int'(env.rng.below(16)); while (other == slot);
        b = flow_in(other);
      end
      plan.send(t, flows[a], flow_cls[a], length());
      for (int i = 1; i < d; i++) fill(t + 64'(i), 2);
      plan.send(t + 64'(d), flows[b], flow_cls[b], length());
      return t + 64'(d);
    endfunction

    // a descriptor in most cycles, or in every cycle without gaps, three in four of them from the row
    function void dense(longint unsigned t, int n, bit gaps = 1);
      for (int i = 0; i < n; i++) begin
        int unsigned r;
        r = env.rng.below(gaps ? 100 : 92);
        if (r < 75) begin
          int x;
          x = int'(env.rng.below(flows.size()));
          plan.send(t + 64'(i), flows[x], flow_cls[x], length(), 0);
        end else if (r < 92) begin
          send_background(t + 64'(i), 0);
        end else begin
          plan.hold(t + 64'(i));
        end
      end
    endfunction

    task pairs();
      longint unsigned last;
      for (int rep = 0; rep < 3; rep++)
      for (int d = 1; d <= 6; d++)
      for (int same = 0; same < 2; same++) begin
        last = pair(env.tcycle + 20, d, same[0]);
        wait_until(last + 2);
      end
      wait_verdicts(last);
    endtask

    task drain_plan();
      while (plan.busy()) tick();
      wait_verdicts(env.tcycle);
    endtask

    // install, read, look up and delete of flows that never send, in the sets with two flows
    task commands_in_row();
      bit [31:0] status;
      way_t      way;
      foreach (commands[i]) begin
        command_full(TB_OP_INSTALL, commands[i], 3'd1, 4'd3, 0, 0, status);
        check(status[1] && !status[2], $sformatf("install in set %0d failed", row_set(i)));
        read_way(status[29:16], way);
        check(way.live && way.tag == tag_of(key, commands[i]) && way.prof == 3, $sformatf(
              "installed way %0h read back with live %0b tag %h profile %0d", status[29:16], way.live,
              way.tag, way.prof));
        command_full(TB_OP_LOOKUP, commands[i], 3'd1, 0, 0, 0, status);
        command_full(TB_OP_DELETE, commands[i], 3'd1, 0, 0, 0, status);
        check(status[1] && !status[2] && status[3], $sformatf("delete in set %0d failed", row_set(i)));
      end
    endtask

    task check_row(longint unsigned from, string what);
      bit own;
      int owned;
      for (int slot = 0; slot < 16; slot++) begin
        bit [63:0] sigs   [$];
        bit [2:0]  classes[$];
        foreach (in_set[slot][k]) begin
          sigs.push_back(flows[in_set[slot][k]]);
          classes.push_back(flow_cls[in_set[slot][k]]);
        end
        check_ways(key, row_set(slot), sigs, classes, from, what);
      end
      foreach (flows[i]) begin
        check_counts(flows[i], flow_cls[i], from, what, own);
        if (own) owned++;
      end
      check(owned == flows.size() - 2, $sformatf("%s: %0d of %0d row flows in ways of their own", what,
                                                 owned, flows.size()));
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      longint unsigned  w;
      longint unsigned  sweep_end;

      key = env.rng.next64();
      row = 8'(env.rng.below(256));
      do quiet_row = 8'(env.rng.below(256)); while (quiet_row == row);
      for (int i = 0; i < 16; i++) begin
        reserved.push_back({row, 4'(i)});
        reserved.push_back({quiet_row, 4'(i)});
      end

      // two flows in sets 0 to 3 beside a command flow, five of one class in sets 7 and 12 so that
      // one of each overflows, three elsewhere
      for (int slot = 0; slot < 16; slot++) begin
        bit [63:0] sigs[$];
        int        n;
        n = (slot < 4) ? 2 : (slot == 7 || slot == 12) ? 5 : 3;
        sigs_in_set(key, row_set(slot), n + ((slot < 4) ? 1 : 0), sigs);
        for (int k = 0; k < n; k++) begin
          in_set[slot].push_back(flows.size());
          flows.push_back(sigs[k]);
          flow_cls.push_back((n == 5) ? 3'd4 : 3'(env.rng.below(8)));
        end
        if (slot < 4) commands.push_back(sigs[n]);
      end
      pool = background_for(key, 400, 8'hff, 50);
      make_stim(pool);

      wait_t0();
      start(14, 0, 24'h00_2000);
      committed();

      // new key under traffic; the row is then read back cleared
      write_expect(TB_HASH_KEY_LO, key[31:0]);
      write_expect(TB_HASH_KEY_HI, key[63:32]);
      wait_until(env.init_to + 2);
      check(env.model.working_key() == key, "working key not loaded by the sweep");
      for (int slot = 0; slot < 16; slot++) expect_cleared(row_set(slot), "after the key sweep");
      expect_cleared({quiet_row, 4'd9}, "after the key sweep");

      // pairs at every distance, then dense traffic with commands among it
      pairs();
      dense(env.tcycle + 20, 3000);
      wait_cycles(400);
      commands_in_row();
      drain_plan();
      check_row(0, "after the dense traffic");

      // AGE_LIMIT written in the middle of traffic in every cycle, which resumes straight after the sweep
      dense(env.tcycle + 20, 3000, 0);
      wait_cycles(1500);
      write_expect(TB_AGE_LIMIT, 12);
      w = env.tcycle;
      sweep_end = w + TB_INIT_DELAY + TB_INIT_VISITS - 1;
      drain_plan();
      check(accepted_in(w) && accepted_in(sweep_end + 1), "traffic not up to the AGE_LIMIT write and straight after its sweep");
      for (int slot = 0; slot < 16; slot++)
      expect_cleared({quiet_row, 4'(slot)}, "after the AGE_LIMIT sweep");
      check_row(w + 1, "after the AGE_LIMIT sweep");
      pairs();
      check_row(w + 1, "after the pairs");
      check_planned("pairs");
      final_checks();
    endtask
  endclass

  // Commits that lower ARMAX and raise ARMIN, with descriptors of the class in every cycle from three
  // before the swap to three after it. The flow sends 60 KB in the window before, far above the low
  // limit and far below the line rate, so the clamp decides the verdicts on each side.
  class test_commit_clamp extends table_test;
    localparam bit [23:0] LINE = 24'h82_3555;
    localparam bit [23:0] LOW = 24'h00_0008;

    bit [63:0] flows[3];

    function new();
      super.new("review_commit_clamp");
    endfunction

    virtual function longint unsigned budget();
      return 180_000;
    endfunction

    task round(int x, bit [2:0] c, bit lower, bit saturate, string what);
      longint unsigned b;
      bit              err;
      bit [31:0]       ar;
      review_verdict_t found[$];

      b = env.next_boundary();
      if (b < env.tcycle + 3000) b += env.window_length();
      for (int i = 0; i < 40; i++) plan.send(b - 2400 + 64'(50 * i), flows[x], c, 14'd1500, 0);
      for (int i = -3; i <= 3; i++) plan.send(b + 64'(i), flows[x], c, 14'd1500);
      write_expect(cls_reg(int'(c), TB_CLS_ARMIN), 32'(lower ? LOW : LINE));
      write_expect(cls_reg(int'(c), TB_CLS_ARMAX), 32'(lower ? LOW : LINE));
      if (saturate) begin
        wait_until(b - 60);
        env.q_force_value[c] = 24'hff_ffff;
      end
      write_at(b - 30, TB_COMMIT, 1, err);
      check(!err, $sformatf("%s: commit refused", what));
      wait_verdicts(b + 3);
      check(env.boundaries[$] == b, $sformatf("%s: no boundary in %0d", what, b));

      verdicts_of(flows[x], c, b - 3, b + 3, found);
      check(found.size() == 7, $sformatf("%s: %0d descriptors around the swap", what, found.size()));
      foreach (found[i])
      check(found[i].admit == ((found[i].acc <= b) == lower), $sformatf(
            "%s: descriptor of class %0d accepted in %0d (swap after %0d) %s", what, c, found[i].acc, b,
            found[i].admit ? "admitted" : "dropped"));
      read_reg(TB_AR_STATUS + 12'(4 * c), ar);
      check(ar == 32'(lower ? LOW : LINE), $sformatf("%s: AR of class %0d 0x%06h after the commit", what, c, ar));
      if (saturate) env.q_force_value[c] = 24'h00_0000;
      wait_cycles(TB_LATENCY + 2);
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      bit [63:0]        sigs[$];

      foreach (flows[i]) sigs_in_set(TB_KEY_RESET, reserve_set(), 1, sigs);
      foreach (flows[i]) flows[i] = sigs[i];
      pool = make_background(300, 8'b0111_0110, 20);
      make_stim(pool);

      // empty queues hold every AR at ARMAX until a commit moves the limits
      wait_t0();
      force_depths(24'h00_0000);
      start(14);
      committed();

      round(0, 3'd3, 1, 0, "ARMAX lowered");
      // the same class raised again, with an update every 8 cycles and no averaging for class 7 from
      // this commit on
      write_expect(TB_TUPD_CFG, 8);
      write_expect(cls_reg(7, TB_CLS_CTRL), 32'h0000_0044);
      round(0, 3'd3, 0, 0, "ARMIN raised");
      // class 7 steps down in the boundary cycle itself, which is a visit of class 7 and an update cycle
      round(1, 3'd7, 1, 1, "ARMAX lowered in a step of the class");
      // class 0 is visited in the first cycle after the swap
      round(2, 3'd0, 1, 0, "ARMAX lowered, class visited after the swap");
      check_planned("around the swaps");
      final_checks();
    endtask
  endclass

  // TUPD_CFG below 8 refused, 8 accepted; then every class steps once in each update period of 8
  // cycles, down under a full queue and up under an empty one once a whole window without traffic
  // has cleared its seen flag, with AR_STATUS read back to back
  class test_tupd_min extends table_test;
    localparam bit [23:0] LINE = 24'h82_3555;
    localparam bit [23:0] QMIN = 24'h00_1000;
    localparam bit [23:0] QMAX = 24'h00_8000;
    localparam int unsigned SHIFT = 2;

    function new();
      super.new("review_tupd_min");
    endfunction

    virtual function longint unsigned budget();
      return 120_000;
    endfunction

    function int unsigned steps(bit down);
      longint unsigned ar;
      int unsigned     n;
      ar = down ? 64'(LINE) : 64'(TB_ARMIN_RESET);
      while (ar != (down ? 64'(TB_ARMIN_RESET) : 64'(LINE))) begin
        if (down) ar = ar - (ar >> SHIFT);
        else ar = ar + (((ar >> SHIFT) == 0) ? 64'd1 : (ar >> SHIFT));
        if (ar < 64'(TB_ARMIN_RESET)) ar = 64'(TB_ARMIN_RESET);
        if (ar > 64'(LINE)) ar = 64'(LINE);
        n++;
      end
      return n;
    endfunction

    // AR_STATUS of the classes in turn until every class has reached the limit; the first cycle
    // each was seen there, counted from the cycle the forced depth reaches the port
    task follow(bit down, longint unsigned limit);
      longint          first[8];
      longint          lo;
      longint          hi;
      longint          need;
      longint unsigned start;
      int unsigned     n;
      bit              all;
      int              c;
      bit [31:0]       ar;
      start = env.tcycle + 2;
      foreach (env.q_force_value[k]) env.q_force_value[k] = down ? 24'hff_ffff : 24'h00_0000;
      foreach (first[k]) first[k] = -1;
      c = 0;
      do begin
        int id;
        bit err;
        id = env.apb_post(0, TB_AR_STATUS + 12'(4 * c), 0);
        apb_wait(id, err, ar);
        if (first[c] < 0 && ar[23:0] == (down ? TB_ARMIN_RESET : LINE))
          first[c] = longint'(env.apb_rsp[id].complete_cycle) - 1 - longint'(start);
        c = (c + 1) % 8;
        all = 1;
        foreach (first[k]) if (first[k] < 0) all = 0;
      end while (!all && env.tcycle < start + limit);
      n = steps(down);
      need = 8 * longint'(n);
      lo = first[0];
      hi = first[0];
      foreach (first[k]) begin
        if (first[k] < lo) lo = first[k];
        if (first[k] > hi) hi = first[k];
      end
      foreach (first[k])
      check(first[k] >= need - 8 && first[k] <= need + 64, $sformatf(
            "class %0d reached %s %0d cycles after the depth changed, %0d steps of 8 cycles need %0d",
            k, down ? "ARMIN" : "ARMAX", first[k], n, need));
      $display("tupd_min: %s in %0d steps, limit first seen after %0d to %0d cycles", down ? "down" : "up", n,
               lo, hi);
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      bit [31:0]        ar;
      longint unsigned  last_seen;
      pool = make_background(400, 8'hff, 40);
      make_stim(pool);

      wait_t0();
      for (int n = 0; n < 8; n++) write_expect(TB_TUPD_CFG, 32'(n), 1);
      write_expect(TB_TUPD_CFG, 32'hff00_0007, 1);
      read_expect(TB_TUPD_CFG, 1024);
      write_expect(TB_TUPD_CFG, 8);
      read_expect(TB_TUPD_CFG, 8);
      write_expect(TB_TUPD_CFG, 7, 1);
      read_expect(TB_TUPD_CFG, 8);
      for (int c = 0; c < 8; c++) begin
        write_expect(cls_reg(c, TB_CLS_QMIN), 32'(QMIN));
        write_expect(cls_reg(c, TB_CLS_QMAX), 32'(QMAX));
        write_expect(cls_reg(c, TB_CLS_CTRL), 32'(SHIFT | (SHIFT << 4)));
      end
      force_depths(24'h00_0000);
      start(14);
      committed();
      read_expect(TB_TUPD_CFG, 8);

      follow(1, 4000);

      // the background stops for the two boundaries that clear every seen flag, because a class
      // that has been seen rises only while one of its flows is held
      plan.background_on = 0;
      wait_cycles(32);
      last_seen = window_index();
      wait_window(last_seen + 2);
      follow(0, 4000);
      plan.background_on = 1;

      // both steps at once: half the classes full, half empty, swapped every 300 cycles
      for (int phase = 0; phase < 6; phase++) begin
        longint unsigned phase_end;
        foreach (env.q_force_value[c])
        env.q_force_value[c] = ((c + phase) % 2 == 0) ? 24'hff_ffff : (phase % 3 == 2) ? 24'h00_4000 : 24'h00_0000;
        phase_end = env.tcycle + 300;
        while (env.tcycle < phase_end) for (int c = 0; c < 8; c++) read_reg(TB_AR_STATUS + 12'(4 * c), ar);
      end
      final_checks();
    endtask
  endclass

  // Commits that change the default and shared profiles of a class, with a new flow of the class, or
  // one more flow of a full set, in every cycle from eight before the swap to eight after it
  class test_commit_profile extends table_test;
    localparam bit [2:0] C = 3'd2;

    bit [63:0] full[$];
    bit [63:0] fresh[$];

    function new();
      super.new("review_commit_profile");
    endfunction

    virtual function longint unsigned budget();
      return 150_000;
    endfunction

    // profiles old and new as default, shared old and new as shared profile
    task round(bit [3:0] prof_old, bit [3:0] prof_new, bit [3:0] shared_new, string what);
      longint unsigned b;
      bit              err;
      bit [31:0]       status;
      review_verdict_t found[$];
      bit [63:0]       first[$];

      write_expect(cls_reg(int'(C), TB_CLS_CTRL), 32'h0000_0644 | (32'(prof_new) << 16) | (32'(shared_new) << 20));
      b = env.next_boundary();
      if (b < env.tcycle + 2000) b += env.window_length();
      for (int i = -8; i <= 8; i++) begin
        if (i % 2 == 0) begin
          first.push_back(fresh.pop_front());
          plan.send(b + 64'(i), first[$], C, 14'd1500);
        end else begin
          plan.send(b + 64'(i), full[4 + (i + 9) % 3], C, 14'd1500);
        end
      end
      write_at(b - 40, TB_COMMIT, 1, err);
      check(!err, $sformatf("%s: commit refused", what));
      wait_verdicts(b + 8);

      for (int i = -8; i <= 8; i++) begin
        bit [63:0] sig;
        sig = (i % 2 == 0) ? first[(i + 8) / 2] : full[4 + (i + 9) % 3];
        verdicts_of(sig, C, b + 64'(i), b + 64'(i), found);
        check(found.size() == 1 && found[0].shared == (i % 2 != 0), $sformatf(
              "%s: descriptor planned for %0d not accepted there as %s", what, b + 64'(i),
              (i % 2 == 0) ? "a new flow" : "an overflow flow"));
      end
      foreach (first[k]) begin
        bit [3:0] expect_prof;
        expect_prof = (b - 8 + 64'(2 * k) <= b) ? prof_old : prof_new;
        command_full(TB_OP_LOOKUP, first[k], C, 0, 0, 0, status);
        read_reg(TB_CMD_RES_FLAGS, status);
        check(status[11:8] == expect_prof, $sformatf(
              "%s: flow first sent in %0d installed with profile %0d, expected %0d", what,
              b - 8 + 64'(2 * k), status[11:8], expect_prof));
      end

      // every flow of the round keeps sending for a window
      for (int k = 0; k < 400; k++) begin
        int x;
        x = int'(env.rng.below(first.size() + 3));
        plan.send(b + 200 + 64'(40 * k), (x < first.size()) ? first[x] : full[4 + x - first.size()], C,
                  length(), 0);
      end
      while (plan.busy()) tick();
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      bit               [11:0] set;
      bit [31:0]        status;

      set = reserve_set();
      sigs_in_set(TB_KEY_RESET, set, 7, full);
      for (int i = 0; i < 18; i++) begin
        bit [63:0] sigs[$];
        sigs_in_set(TB_KEY_RESET, reserve_set(), 1, sigs);
        fresh.push_back(sigs[0]);
      end
      pool = make_background(300, 8'b1111_1011, 30);
      make_stim(pool);

      // weights 1/32, 8, 1/16 and 4 for profiles 1 to 4, and a share of 1,024 bytes per window
      wait_t0();
      write_expect(prof_reg(1, 0), 32'h0008);
      write_expect(prof_reg(2, 0), 32'h0800);
      write_expect(prof_reg(3, 0), 32'h0010);
      write_expect(prof_reg(4, 0), 32'h0400);
      write_expect(cls_reg(int'(C), TB_CLS_CTRL), 32'h0031_0644);
      start(14, 0, 24'h00_2000);
      committed();

      // the set filled by four flows of the class, whose further flows fall back to the shared entry
      for (int i = 0; i < 4; i++) plan.send(env.tcycle + 20 + 64'(i), full[i], C, 14'd200);
      wait_verdicts(env.tcycle + 30);
      for (int i = 0; i < 4; i++) begin
        command(TB_OP_LOOKUP, full[i], C, 0, 0, 0, status);
        check(status[3] && status[29:16] == {2'(i), set}, "set not filled in way order");
      end

      round(1, 2, 4, "default 1 to 2, shared 3 to 4");
      round(2, 1, 3, "default 2 to 1, shared 4 to 3");
      check_planned("around the swaps");
      final_checks();
    endtask
  endclass

  // Ways read by index: freed by a delete, filled so that further flows of their classes fall back to
  // the shared entries, stale before and after the scrub pass reaches them, and flushed before and
  // after the flush sweep does. The raw fields of ways that are not live are checked against the
  // lengths the test sent.
  class test_read_index extends table_test;
    localparam int unsigned AGE = 2;
    localparam bit [11:0] SET_STALE = 12'd4000;
    localparam bit [11:0] SET_SCRUBBED = 12'd5;
    localparam bit [11:0] SET_FLUSHED = 12'd4001;
    localparam bit [11:0] SET_SWEPT = 12'd6;
    localparam bit [2:0] C_FLUSH = 3'd5;

    function new();
      super.new("review_read_index");
    endfunction

    virtual function longint unsigned budget();
      return 340_000;
    endfunction

    // descriptors of one flow in consecutive cycles from t; returns the sum of their lengths
    function bit [27:0] burst(longint unsigned t, bit [63:0] sig, bit [2:0] cls, int n);
      bit [27:0] sum;
      sum = 0;
      for (int i = 0; i < n; i++) begin
        bit [13:0] len;
        len = length();
        plan.send(t + 64'(i), sig, cls, len);
        sum += 28'(len);
      end
      return sum;
    endfunction

    function void expect_way(way_t way, bit valid, bit live, bit [63:0] sig, bit [2:0] cls,
                             longint unsigned window, bit [27:0] ct, string what);
      check(way.valid == valid && way.live == live && way.hit == live && !way.pinned && !way.mark &&
            way.prof == 0 && way.tag == tag_of(TB_KEY_RESET, sig) && way.cls == cls &&
            way.epoch == epoch_of(window) && way.ct == ct && way.cprev == 0, $sformatf(
            {"%s: way %0h valid %0b live %0b hit %0b pinned %0b mark %0b profile %0d tag %h class %0d epoch %0d ",
             "ct %0d cprev %0d; expected valid %0b live %0b tag %h class %0d epoch %0d ct %0d cprev 0"},
            what, way.flow, way.valid, way.live, way.hit, way.pinned, way.mark, way.prof, way.tag, way.cls,
            way.epoch, way.ct, way.cprev, valid, live, tag_of(TB_KEY_RESET, sig), cls, epoch_of(window), ct));
    endfunction

    function bit [13:0] flow_of(bit [63:0] sig, bit [2:0] cls);
      review_verdict_t found[$];
      verdicts_of(sig, cls, 0, env.tcycle, found);
      if (found.size() == 0) begin
        fail($sformatf("no verdict of %h", sig));
        return 0;
      end
      foreach (found[i])
      check(!found[i].shared && found[i].flow == found[0].flow, $sformatf(
            "flow %h charged to %0h and %0h (shared %0b)", sig, found[0].flow, found[i].flow, found[i].shared));
      return found[0].flow;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] stale_sig;
      bit               [63:0] scrubbed_sig;
      bit               [63:0] flushed_sig;
      bit               [63:0] swept_sig;
      bit               [63:0] deleted[$];
      bit               [63:0] full   [$];
      bit               [ 2:0] full_cls[7];
      bit               [27:0] sum    [string];
      bit               [27:0] full_sum[4];
      bit               [11:0] set_deleted;
      bit               [11:0] set_full;
      bit               [13:0] flow_deleted;
      bit               [31:0] status;
      bit               [31:0] data;
      bit               [63:0] sigs   [$];
      way_t                    way;
      review_verdict_t         found  [$];
      longint unsigned         t;
      longint unsigned         w1;
      longint unsigned         b;
      bit                      err;

      reserved.push_back(SET_STALE);
      reserved.push_back(SET_SCRUBBED);
      reserved.push_back(SET_FLUSHED);
      reserved.push_back(SET_SWEPT);
      set_deleted = reserve_set();
      set_full = reserve_set();
      sigs_in_set(TB_KEY_RESET, SET_STALE, 1, sigs);
      sigs_in_set(TB_KEY_RESET, SET_SCRUBBED, 1, sigs);
      sigs_in_set(TB_KEY_RESET, SET_FLUSHED, 1, sigs);
      sigs_in_set(TB_KEY_RESET, SET_SWEPT, 1, sigs);
      stale_sig = sigs[0];
      scrubbed_sig = sigs[1];
      flushed_sig = sigs[2];
      swept_sig = sigs[3];
      sigs_in_set(TB_KEY_RESET, set_deleted, 2, deleted);
      sigs_in_set(TB_KEY_RESET, set_full, 7, full);
      full_cls = '{3'd4, 3'd4, 3'd7, 3'd7, 3'd4, 3'd4, 3'd7};
      pool = make_background(300, 8'b1101_1111, 30);
      make_stim(pool);

      // entries go stale two windows after their last update, and a scrub pass starts every 16 windows
      wait_t0();
      write_expect(TB_AGE_LIMIT, AGE);
      write_expect(TB_SCRUB_CFG, 4);
      start(14, 0, 24'h00_2000);
      wait_window(1);
      wait_cycles(100);

      // window 1: the flows that will go stale, a flow to delete and a set filled by two classes
      t = env.tcycle + 20;
      sum["stale"] = burst(t, stale_sig, 3'd0, 3);
      sum["scrubbed"] = burst(t + 10, scrubbed_sig, 3'd0, 3);
      sum["deleted"] = burst(t + 20, deleted[0], 3'd1, 3);
      for (int i = 0; i < 4; i++) full_sum[i] = burst(t + 30 + 64'(i), full[i], full_cls[i], 1);
      for (int i = 4; i < 7; i++) void'(burst(t + 40 + 64'(2 * i), full[i], full_cls[i], 2));
      wait_verdicts(t + 60);
      w1 = window_of(t);
      check(window_of(t + 60) == w1, "window 1 traffic crossed a boundary");

      // a deleted way keeps its fields with valid 0, and the next new flow of the set takes it
      flow_deleted = flow_of(deleted[0], 3'd1);
      command_full(TB_OP_DELETE, deleted[0], 3'd1, 0, 0, 0, status);
      check(status[1] && !status[2] && status[3], "delete failed");
      read_way(flow_deleted, way);
      expect_way(way, 0, 0, deleted[0], 3'd1, w1, sum["deleted"], "deleted way");
      t = env.tcycle + 20;
      sum["after delete"] = burst(t, deleted[1], 3'd1, 2);
      wait_verdicts(t + 2);
      check(flow_of(deleted[1], 3'd1) == flow_deleted, "new flow of the set not placed in the deleted way");
      read_way(flow_deleted, way);
      expect_way(way, 1, 1, deleted[1], 3'd1, window_of(t), sum["after delete"], "deleted way reused");

      // the set filled in way order by flows of classes 4 and 7, whose later flows are shared
      for (int i = 0; i < 4; i++) begin
        check(flow_of(full[i], full_cls[i]) == {2'(i), set_full}, "full set not filled in way order");
        read_way({2'(i), set_full}, way);
        expect_way(way, 1, 1, full[i], full_cls[i], w1, full_sum[i], "way of the full set");
      end
      for (int i = 4; i < 7; i++) begin
        verdicts_of(full[i], full_cls[i], 0, env.tcycle, found);
        foreach (found[k])
        check(found.size() == 2 && found[k].shared && found[k].flow == 14'(full_cls[i]), $sformatf(
              "flow %0d of the full set not charged to the shared entry of class %0d", i, full_cls[i]));
      end

      // window w1 + 2: stale ways report their raw fields, and a flow of the full set takes way 0
      wait_window(w1 + 64'(AGE));
      wait_cycles(100);
      read_way(flow_of(stale_sig, 3'd0), way);
      expect_way(way, 1, 0, stale_sig, 3'd0, w1, sum["stale"], "stale way");
      for (int i = 0; i < 4; i++) begin
        read_way({2'(i), set_full}, way);
        expect_way(way, 1, 0, full[i], full_cls[i], w1, full_sum[i], "stale way of the full set");
      end
      t = env.tcycle + 20;
      sum["full"] = burst(t, full[4], full_cls[4], 1);
      wait_verdicts(t + 1);
      verdicts_of(full[4], full_cls[4], t, t, found);
      check(found.size() == 1 && !found[0].shared && found[0].flow == {2'd0, set_full},
            "overflow flow did not take the stale way 0");
      read_way({2'd0, set_full}, way);
      expect_way(way, 1, 1, full[4], full_cls[4], window_of(t), sum["full"], "stale way reused");

      // the pass of epoch 16: set 4000 read as the pass starts, set 5 once it has passed, then set
      // 4000 again after the pass
      wait_window(15);
      b = env.next_boundary();
      wait_until(b - 200);
      write_expect(TB_CMD_ARG, {2'b0, flow_of(stale_sig, 3'd0), 16'b0});
      command_at(b + 2, TB_OP_READ, status);
      command_results();
      check(window_of(command_start()) == 16 && command_start() <= b + 4, $sformatf(
            "read of set 4000 started in %0d, the pass in %0d", command_start(), b + 1));
      read_reg(TB_CMD_RES_CT, data);
      check(data[27:0] == sum["stale"], "stale way changed before the pass reached it");
      read_reg(TB_CMD_RES_FLAGS, data);
      check(data[0] && !data[3], $sformatf("set 4000 at the start of the pass: flags 0x%08h", data));
      read_way(flow_of(scrubbed_sig, 3'd0), way);
      expect_way(way, 0, 0, scrubbed_sig, 3'd0, w1, sum["scrubbed"], "stale way after the pass reached it");
      read_reg(TB_STATUS, data);
      check(data[4], "scrub pass over before set 4000 was read again");
      do begin
        wait_cycles(100);
        read_reg(TB_STATUS, data);
      end while (data[4]);
      read_way(flow_of(stale_sig, 3'd0), way);
      expect_way(way, 0, 0, stale_sig, 3'd0, w1, sum["stale"], "stale way after the pass");

      // a flush of class 5: set 4001 read before the sweep reaches it, set 6 after, set 4001 at the end
      t = env.tcycle + 20;
      sum["flushed"] = burst(t, flushed_sig, C_FLUSH, 3);
      sum["swept"] = burst(t + 10, swept_sig, C_FLUSH, 3);
      wait_verdicts(t + 13);
      read_way(flow_of(flushed_sig, C_FLUSH), way);
      expect_way(way, 1, 1, flushed_sig, C_FLUSH, window_of(t), sum["flushed"], "way before the flush");
      write_expect(TB_FLUSH, 32'(C_FLUSH));
      read_way(flow_of(flushed_sig, C_FLUSH), way);
      expect_way(way, 1, 0, flushed_sig, C_FLUSH, window_of(t), sum["flushed"], "flushed way before its visit");
      read_way(flow_of(swept_sig, C_FLUSH), way);
      expect_way(way, 0, 0, swept_sig, C_FLUSH, window_of(t), sum["swept"], "flushed way after its visit");
      read_reg(TB_STATUS, data);
      check(data[3], "flush sweep over before set 4001 was read again");
      wait_flush_done();
      read_way(flow_of(flushed_sig, C_FLUSH), way);
      expect_way(way, 0, 0, flushed_sig, C_FLUSH, window_of(t), sum["flushed"], "flushed way after the sweep");
      check(window_of(env.tcycle) < window_of(t) + 64'(AGE), "flush reads not within the age limit");
      check_planned("bursts");
      final_checks();
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    test_shared_profile  t_shared;
    test_flush_classes   t_flush_classes;
    test_flush_saturated t_flush_saturated;
    test_unpin_aging     t_unpin;
    test_first_cycle     t_first;
    test_evict_in_flight t_evict;
    test_scrub_flush     t_scrub_flush;
    test_flow_distance   t_distance;
    test_location_row    t_row;
    test_commit_clamp    t_clamp;
    test_tupd_min        t_tupd;
    test_commit_profile  t_profile;
    test_read_index      t_read;
    case (name)
      "review_shared_profile": begin
        t_shared = new();
        return t_shared;
      end
      "review_flush_classes": begin
        t_flush_classes = new();
        return t_flush_classes;
      end
      "review_flush_saturated": begin
        t_flush_saturated = new();
        return t_flush_saturated;
      end
      "review_unpin_aging_fast": begin
        t_unpin = new(name, 1);
        return t_unpin;
      end
      "review_unpin_aging_slow": begin
        t_unpin = new(name, 0);
        return t_unpin;
      end
      "review_first_cycle": begin
        t_first = new();
        return t_first;
      end
      "review_evict_in_flight": begin
        t_evict = new();
        return t_evict;
      end
      "review_scrub_flush": begin
        t_scrub_flush = new();
        return t_scrub_flush;
      end
      "review_flow_distance": begin
        t_distance = new();
        return t_distance;
      end
      "review_location_row": begin
        t_row = new();
        return t_row;
      end
      "review_commit_clamp": begin
        t_clamp = new();
        return t_clamp;
      end
      "review_tupd_min": begin
        t_tupd = new();
        return t_tupd;
      end
      "review_commit_profile": begin
        t_profile = new();
        return t_profile;
      end
      "review_read_index": begin
        t_read = new();
        return t_read;
      end
      default: return null;
    endcase
  endfunction
endpackage
