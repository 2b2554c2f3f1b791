/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package brc_afd_reconfig_tests_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;
  import brc_afd_review_tests_pkg::*;

  // bank contents of one generation, as the test wrote them
  class gen_bank;
    int unsigned k = 16;
    int unsigned tupd = 1024;
    bit [23:0]   qmin   [8];
    bit [23:0]   qmax   [8];
    bit [23:0]   armin  [8];
    bit [23:0]   armax  [8];
    bit [31:0]   ctrl   [8];
    bit [15:0]   weight [16];
    bit [20:0]   floor  [16];

    function new();
      for (int c = 0; c < 8; c++) begin
        qmin[c]  = 24'h00_4000;
        qmax[c]  = 24'h01_0000;
        armin[c] = TB_ARMIN_RESET;
        armax[c] = TB_ARMAX_RESET;
        ctrl[c]  = 32'h0000_0644;
      end
      for (int p = 0; p < 16; p++) begin
        weight[p] = 16'h0100;
        floor[p]  = 0;
      end
    endfunction

    function int unsigned inc_shift(int c);
      return int'(ctrl[c][3:0]);
    endfunction

    function int unsigned dec_shift(int c);
      return int'(ctrl[c][7:4]);
    endfunction

    function int unsigned avg_shift(int c);
      return int'(ctrl[c][11:8]);
    endfunction

    function bit [23:0] clamp(longint unsigned value, int c);
      if (value < 64'(armin[c])) value = 64'(armin[c]);
      if (value > 64'(armax[c])) value = 64'(armax[c]);
      return value[23:0];
    endfunction
  endclass

  // generations, their commit cycles and the shadow writes
  virtual class reconfig_test extends table_test;
    gen_bank         banks      [int];
    longint unsigned commit_at  [int];
    int              last_gen;

    function new(string test_name);
      super.new(test_name);
      banks[0] = new();
    endfunction

    task write_bank(gen_bank b, bit profiles);
      write_expect(TB_WIN_CFG, 32'(b.k));
      write_expect(TB_TUPD_CFG, 32'(b.tupd));
      for (int c = 0; c < 8; c++) begin
        write_expect(cls_reg(c, TB_CLS_QMIN), 32'(b.qmin[c]));
        write_expect(cls_reg(c, TB_CLS_QMAX), 32'(b.qmax[c]));
        write_expect(cls_reg(c, TB_CLS_ARMIN), 32'(b.armin[c]));
        write_expect(cls_reg(c, TB_CLS_ARMAX), 32'(b.armax[c]));
        write_expect(cls_reg(c, TB_CLS_CTRL), b.ctrl[c]);
      end
      if (profiles)
        for (int p = 0; p < 16; p++) begin
          write_expect(prof_reg(p, 0), 32'(b.weight[p]));
          write_expect(prof_reg(p, 1), 32'(b.floor[p]));
        end
    endtask

    // COMMIT written for generation g, carried out at the next boundary
    task request_commit(int g, output longint unsigned b);
      write_expect(TB_COMMIT, 1);
      b = env.next_boundary();
      check(env.commit_pending && env.gen == g - 1, $sformatf("commit of generation %0d not pending", g));
      commit_at[g] = b;
      last_gen = g;
    endtask

    task wait_commit(int g);
      while (env.gen < g) tick();
      check(env.boundaries[env.boundaries.size()-1] == commit_at[g], $sformatf(
            "generation %0d taken in %0d, planned for %0d", g, env.boundaries[env.boundaries.size()-1],
            commit_at[g]));
    endtask

    // generation whose bank an operation started in cycle t carries
    function int gen_at(longint unsigned t);
      int g;
      g = 0;
      foreach (commit_at[i]) if (commit_at[i] < t && i > g) g = i;
      return g;
    endfunction

    function bit pending_at(longint unsigned e, longint unsigned w, int g);
      return commit_at.exists(g) && e >= w && e <= commit_at[g] + 13;
    endfunction
  endclass

  // Fair share worked again from the interface specification, cycle by cycle, for classes whose
  // queue depth is forced. A class of busy_classes is predicted only where its held and seen flags
  // cannot change the step, which the test arranges by holding its queue above QMAX.
  class share_tracker extends brc_afd_observer;
    localparam int HISTORY = 1024;

    brc_afd_env            env;
    gen_bank               banks      [int];
    bit           [7:0]    busy_classes;
    int                    gen_active;
    int unsigned           count;
    longint unsigned       avg        [8];
    bit           [23:0]   depth_prev [8];
    bit           [23:0]   ar         [8];
    bit                    step_flag  [8];
    bit           [191:0]  held       [HISTORY];
    longint unsigned       held_at    [HISTORY];
    longint unsigned       last_update;
    longint unsigned       commits    [$];
    longint unsigned       phase      [$];
    int unsigned           ambiguous;
    int unsigned           gen_errors;
    longint unsigned       gen_checked;
    string                 first_gen_error;

    function new(brc_afd_env test_env, bit [7:0] busy);
      env = test_env;
      busy_classes = busy;
      gen_active = 0;
      count = 0;
      for (int c = 0; c < 8; c++) begin
        avg[c] = 0;
        depth_prev[c] = 0;
        ar[c] = TB_ARMAX_RESET;
        step_flag[c] = 0;
      end
    endfunction

    // AR of class c held in cycle t, as a read carried out in t returns it
    function bit ar_held(longint unsigned t, int c, output bit [23:0] value);
      int slot;
      slot = int'(t % 64'(HISTORY));
      value = held[slot][24*c+:24];
      return held_at[slot] == t;
    endfunction

    virtual function void on_cycle(longint unsigned cycle);
      gen_bank         now_bank;
      gen_bank         next_bank;
      int              next_gen;
      int              v;
      int              slot;
      bit              commit;
      bit              update;
      longint unsigned value[8];
      longint signed   diff;

      next_gen  = int'(env.gen);
      commit    = next_gen != gen_active;
      now_bank  = banks[gen_active];
      next_bank = banks[next_gen];
      update    = count == now_bank.tupd - 1;
      v         = int'(cycle % 8);

      slot = int'(cycle % 64'(HISTORY));
      held_at[slot] = cycle;
      for (int c = 0; c < 8; c++) begin
        held[slot][24*c+:24] = ar[c];
        value[c] = 64'(ar[c]);
      end

      // step of the visited class with the bank of this cycle
      if (step_flag[v]) begin
        longint unsigned a;
        longint unsigned up;
        a = avg[v] >> 16;
        up = value[v] >> now_bank.inc_shift(v);
        if (up == 0) up = 1;
        if (a >= 64'(now_bank.qmax[v])) value[v] = value[v] - (value[v] >> now_bank.dec_shift(v));
        else if (a < 64'(now_bank.qmin[v])) begin
          if (!busy_classes[v]) value[v] = value[v] + up;
          else if (next_bank.clamp(value[v] + up, v) != next_bank.clamp(value[v], v)) ambiguous++;
        end
        step_flag[v] = 0;
      end
      if (update) begin
        for (int c = 0; c < 8; c++) step_flag[c] = 1;
        last_update = cycle;
      end

      // every class clamped to the bank of the next cycle
      for (int c = 0; c < 8; c++) ar[c] = next_bank.clamp(value[c], c);

      diff = longint'({depth_prev[v], 16'd0}) - longint'(avg[v]);
      avg[v] = 64'(longint'(avg[v]) + (diff >>> now_bank.avg_shift(v)));
      for (int c = 0; c < 8; c++) depth_prev[c] = env.ports.q_depth[24*c+:24];

      count = (update || commit) ? 0 : count + 1;
      if (commit) begin
        commits.push_back(cycle);
        phase.push_back(cycle - last_update);
        gen_active = next_gen;
      end
    endfunction

    // every verdict carries the generation of its acceptance cycle
    virtual function void on_verdict(afd_acc_t d, brc_afd_verdict_t v, bit admit);
      int want;
      want = 0;
      foreach (commits[i]) if (commits[i] < d.cycle) want++;
      gen_checked++;
      if (env.ports.vrd_gen != 8'(want)) begin
        gen_errors++;
        if (gen_errors == 1)
          first_gen_error = $sformatf("descriptor accepted in %0d has vrd_gen %0d, expected %0d",
                                      d.cycle, env.ports.vrd_gen, want);
      end
    endfunction
  endclass

  // Commits under full load at every distance from 0 to 8 cycles after an update cycle, each
  // changing the update period, limits and shifts of every class. AR is worked independently for
  // four classes held above QMAX and four empty classes without traffic, and read back to back
  // around each commit.
  class test_commit_phase extends reconfig_test;
    localparam int LAST_GEN = 10;

    // 2^14 mod N of each generation places the next commit that many cycles after an update cycle
    int unsigned  tupd_of     [LAST_GEN+1] = '{1024, 43, 8191, 16381, 9, 11, 19, 53, 23, 8, 1024};
    share_tracker tracker;
    int           reads;

    function new();
      super.new("reconfig_commit_phase");
    endfunction

    virtual function longint unsigned budget();
      return 260_000;
    endfunction

    function gen_bank settings(int g);
      gen_bank b;
      b = new();
      b.k = 14;
      b.tupd = tupd_of[g];
      for (int c = 0; c < 4; c++) begin
        b.qmin[c] = 24'h00_1000 + 24'(c * 256);
        b.qmax[c] = 24'h00_8000 + 24'(g * 4096 + c * 256);
        b.armin[c] = 24'(256 * (1 + (g + c) % 4));
        b.armax[c] = ((g + c) % 3 == 0) ? 24'h30_0000 + 24'(c * 4096) : TB_ARMAX_RESET;
        b.ctrl[c] = {20'h0, 4'(3 + (g + c) % 4), 4'(10 + (g + c) % 6), 4'h4};
      end
      for (int c = 4; c < 8; c++) begin
        b.qmin[c] = 24'h00_0100 + 24'(g * 16);
        b.qmax[c] = 24'h02_0000;
        b.armin[c] = 24'h00_0040 + 24'(c);
        b.armax[c] = ((g + c) % 2 == 0) ? 24'hff_ffff : 24'h40_0000 + 24'(c * 65536);
        b.ctrl[c] = {20'h0, 4'(3 + (g + c) % 4), 4'h4, 4'(12 + (g + c) % 4)};
      end

      // AR' on 25 bits, a step to zero, ARMIN above ARMAX, a fixed share and a climb from zero
      if (g == 5) begin
        b.ctrl[4][3:0] = 4'h0;
        b.armax[4] = 24'hff_ffff;
      end
      // the average of a full queue stays one byte short of 2^24 - 1 unless its shift is zero
      if (g == 3 || g == 4) b.qmax[3] = 24'hff_ffff;
      if (g == 4) b.ctrl[3][11:8] = 4'h0;
      if (g == 6) begin
        b.ctrl[1][7:4] = 4'h0;
        b.armin[1] = 0;
      end
      if (g == 7) begin
        b.armin[2] = 24'h30_0000;
        b.armax[2] = 24'h20_0000;
      end
      if (g == 8) begin
        b.armin[6] = 24'h12_3456;
        b.armax[6] = 24'h12_3456;
        b.armin[5] = 0;
        b.armax[5] = 0;
      end
      if (g == 9) b.armin[5] = 0;
      return b;
    endfunction

    task check_ar(int id, int c, string what);
      bit              err;
      bit [31:0]       data;
      bit [23:0]       want;
      longint unsigned e;
      apb_wait(id, err, data);
      e = env.apb_rsp[id].complete_cycle - 1;
      if (!tracker.ar_held(e, c, want)) begin
        fail($sformatf("%s: no worked AR for cycle %0d", what, e));
        return;
      end
      reads++;
      check(!err && data == 32'(want), $sformatf(
            "%s: AR_STATUS[%0d] read in %0d is 0x%06h, the specification gives 0x%06h", what, c, e,
            data, want));
    endtask

    // the corner cases of the settings above, as the worked fair share reached them
    function void reached(int g);
      case (g)
        3: check(tracker.avg[3] >> 16 == 64'hff_fffe, "average of the full queue of class 3 not one byte short");
        4: check(tracker.avg[3] >> 16 == 64'hff_ffff, "average of the full queue of class 3 not at 2^24 - 1");
        5: check(tracker.ar[4] == 24'hff_ffff, "AR of class 4 not doubled up to 0xFFFFFF");
        6: check(tracker.ar[1] == 0, "AR of class 1 not stepped down to 0");
        7: check(tracker.ar[2] == 24'h20_0000, "AR of class 2 not at ARMAX below ARMIN");
        9: check(tracker.ar[5] > 0 && tracker.ar[5] < 24'h00_1000, $sformatf(
                  "AR of class 5 at 0x%06h, not climbing from 0 by the minimum step", tracker.ar[5]));
        default: ;
      endcase
    endfunction

    task read_all_ar(string what);
      int ids[8];
      for (int c = 0; c < 8; c++) ids[c] = env.apb_post(0, TB_AR_STATUS + 12'(4 * c), 0);
      for (int c = 0; c < 8; c++) check_ar(ids[c], c, what);
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      longint unsigned  b;

      tracker = new(env, 8'h0f);
      tracker.banks[0] = banks[0];
      env.observer = tracker;
      for (int c = 0; c < 8; c++) begin
        env.q_force[c] = 1;
        env.q_force_value[c] = (c < 4) ? 24'hff_ffff : 24'h00_0000;
      end
      pool = new(env.rng.next64());
      pool.add_random_flows(300, 8'h0f);
      pool.enabled = 0;
      set_stim(pool);

      wait_t0();
      banks[1] = settings(1);
      tracker.banks[1] = banks[1];
      write_bank(banks[1], 0);
      request_commit(1, b);
      wait_init_done();
      pool.enabled = 1;
      wait_commit(1);
      wait_cycles(16);

      for (int g = 2; g <= LAST_GEN; g++) begin
        string what;
        int    ids  [$];
        int    first;
        wait_cycles(4000);
        read_all_ar($sformatf("generation %0d, mid window", g - 1));
        reached(g - 1);
        banks[g] = settings(g);
        tracker.banks[g] = banks[g];
        write_bank(banks[g], 0);
        request_commit(g, b);
        what = $sformatf("commit of generation %0d in %0d", g, b);

        // AR of every class read back to back from b-36 to about b+50
        wait_until(b - 38);
        first = g % 8;
        for (int i = 0; i < 30; i++) ids.push_back(env.apb_post(0, TB_AR_STATUS + 12'(4 * ((first + i) % 8)), 0));
        foreach (ids[i]) check_ar(ids[i], (first + i) % 8, what);
        wait_commit(g);
        wait_cycles(16);
        read_expect(TB_STATUS, {16'h0, 8'(g), 8'h00}, 32'h0000_ff1f);
      end
      wait_cycles(4000);
      read_all_ar("last generation");
      pool.enabled = 0;
      wait_cycles(TB_LATENCY + 4);

      // distance of each commit from the update cycle before it
      check(tracker.phase.size() == LAST_GEN, $sformatf("%0d commits worked, %0d planned", tracker.phase.size(),
                                                          LAST_GEN));
      for (int g = 2; g <= LAST_GEN && g <= tracker.phase.size(); g++) begin
        longint unsigned want;
        want = 64'(16384 % tupd_of[g-1]);
        check(tracker.phase[g-1] == want, $sformatf(
              "commit of generation %0d %0d cycles after an update cycle, planned %0d", g,
              tracker.phase[g-1], want));
        $display("reconfig_commit_phase: generation %0d committed in %0d, %0d cycles after an update cycle", g,
                 tracker.commits[g-1], tracker.phase[g-1]);
      end
      check(tracker.ambiguous == 0, $sformatf("%0d steps of a busy class below QMIN", tracker.ambiguous));
      check(tracker.gen_errors == 0, tracker.first_gen_error);
      check(tracker.gen_checked > 150_000, $sformatf("only %0d verdicts checked for their generation",
                                                     tracker.gen_checked));
      check(reads == 30 * (LAST_GEN - 1) + 8 * LAST_GEN, $sformatf("%0d AR reads checked", reads));
      expect_no_forced("descriptor in every cycle");
    endtask
  endclass

  // planned traffic whose LFSR samples are worked from the seed, one leap per accepted descriptor
  class stim_sampled extends stim_planned;
    bit [30:0] lfsr = 31'h0000_ace1;
    bit [15:0] samples[$];

    function new(brc_afd_env test_env);
      super.new(test_env);
    endfunction

    virtual function void on_verdict(longint unsigned cycle, bit [63:0] sig, bit [2:0] cls,
                                     bit [13:0] len, bit admit, bit shared, bit [13:0] flow);
      super.on_verdict(cycle, sig, cls, len, admit, shared, flow);
      samples.push_back(lfsr[15:0]);
      for (int i = 0; i < 16; i++)
      lfsr = {lfsr[29:0], lfsr[30] ^ lfsr[27] ^ lfsr[25] ^ lfsr[23] ^ lfsr[15] ^ lfsr[9] ^ lfsr[8] ^ lfsr[4]};
    endfunction
  endclass

  typedef enum {
    KIND_RULE,
    KIND_KEPT,
    KIND_ZERO
  } floor_kind_e;

  // Test flows of class 2, each installed with its own profile, at a share fixed by ARMIN = ARMAX,
  // through three generations that change the window, the share, the weights and the floors. Every
  // verdict of a test flow is worked from the drop rule with counts summed from its own lengths and
  // the sample of its position in the LFSR sequence.
  class test_floor_weight extends reconfig_test;
    localparam int FLOWS = 8;
    localparam bit [2:0] CLS = 3'd2;
    localparam int WINDOWS = 6;

    bit          [63:0] sigs      [FLOWS];
    bit          [11:0] sets      [FLOWS];
    bit          [23:0] share_of  [4];
    int                 window_gen[WINDOWS];
    longint unsigned    starts    [WINDOWS+1];
    floor_kind_e        intent    [4][FLOWS];
    stim_sampled        sampled;

    function new();
      super.new("reconfig_floor_weight");
    endfunction

    virtual function longint unsigned budget();
      return 220_000;
    endfunction

    function void set_profile(gen_bank b, int p, bit [15:0] weight, bit [20:0] floor);
      b.weight[p] = weight;
      b.floor[p] = floor;
    endfunction

    // flow f uses profile f + 1
    function gen_bank settings(int g);
      gen_bank b;
      b = new();
      b.k = (g == 2) ? 15 : 14;
      b.armin[CLS] = share_of[g];
      b.armax[CLS] = share_of[g];
      case (g)
        1: begin
          set_profile(b, 1, 16'h0000, 21'd0);
          set_profile(b, 2, 16'h0000, 21'd30000);
          set_profile(b, 3, 16'h0100, 21'h1f_ffff);
          set_profile(b, 4, 16'h0001, 21'd0);
          set_profile(b, 5, 16'hffff, 21'd0);
          set_profile(b, 6, 16'h0100, 21'd0);
          set_profile(b, 7, 16'h0100, 21'd9000);
          set_profile(b, 8, 16'h0000, 21'd30000);
        end
        2: begin
          set_profile(b, 1, 16'h0000, 21'h1f_ffff);
          set_profile(b, 2, 16'h0000, 21'd0);
          set_profile(b, 3, 16'hffff, 21'd0);
          set_profile(b, 4, 16'h0000, 21'h1f_ffff);
          set_profile(b, 5, 16'h0000, 21'd0);
          set_profile(b, 6, 16'h0080, 21'd0);
          set_profile(b, 7, 16'h0100, 21'd0);
          set_profile(b, 8, 16'h0200, 21'd0);
        end
        default: begin
          set_profile(b, 1, 16'h0000, 21'd0);
          set_profile(b, 2, 16'h0000, 21'd30000);
          set_profile(b, 3, 16'h0100, 21'h1f_ffff);
          set_profile(b, 4, 16'h0001, 21'd0);
          set_profile(b, 5, 16'hffff, 21'h1f_ffff);
          set_profile(b, 6, 16'h0000, 21'd9999);
          set_profile(b, 7, 16'h0100, 21'd0);
          set_profile(b, 8, 16'h0000, 21'h1f_ffff);
        end
      endcase
      return b;
    endfunction

    // packets of flow f in every window: count, length (0 for random), and one extra packet of extra bytes
    int counts[FLOWS] = '{6, 20, 900, 4, 900, 10, 8, 20};
    int lengths[FLOWS] = '{0, 1500, 1500, 64, 1500, 1200, 1165, 1500};

    function void pattern(int f, output int count, output int len, output int extra);
      extra = 0;
      count = counts[f];
      len = lengths[f];
      if (f == 7) extra = 1;
    endfunction

    function void plan_window(int j);
      longint unsigned s;
      longint unsigned length;
      s = starts[j] + (seed * 7) % 50;
      length = starts[j+1] - starts[j];

      // window 0 has no fixed share and carries only flows 1 and 6, at four times their allotment of
      // window 1, which then sees R equal to Aprev through kp = 2
      if (j == 0) begin
        for (int i = 0; i < 80; i++) plan.send(s + 8192 + 64'(i) * 700, sigs[1], CLS, 14'd1500, 0);
        for (int i = 0; i < 32; i++) plan.send(s + 8200 + 64'(i) * 1700, sigs[6], CLS, 14'd1165, 0);
        return;
      end

      for (int f = 0; f < FLOWS; f++) begin
        int              count;
        int              len;
        int              extra;
        longint unsigned spacing;
        pattern(f, count, len, extra);
        spacing = (length - 400) / 64'(count);
        for (int i = 0; i < count; i++)
          plan.send(s + 100 + 64'(3 * f) + 64'(i) * spacing, sigs[f], CLS,
                    14'((len == 0) ? env.rng.range(64, 1500) : len), 0);
        if (extra != 0) plan.send(s + length - 200, sigs[f], CLS, 14'(extra), 0);
      end
    endfunction

    function int window_at(longint unsigned t);
      for (int j = 0; j < WINDOWS; j++) if (t >= starts[j] && t < starts[j+1]) return j;
      return WINDOWS;
    endfunction

    function bit rule(gen_bank b, int p, bit [23:0] ar, int kc, int kp, longint unsigned r,
                      longint unsigned c, bit [15:0] u, output floor_kind_e kind,
                      output longint unsigned allotment);
      longint unsigned share;
      longint unsigned prev;
      longint unsigned cur;
      longint unsigned factor;
      share = (64'(b.weight[p]) * 64'(ar)) >> 11;
      if (share < 64'(b.floor[p])) share = 64'(b.floor[p]);
      prev = share << kp;
      cur = share << kc;
      if (prev > 64'h0fff_ffff) prev = 64'h0fff_ffff;
      if (cur > 64'h0fff_ffff) cur = 64'h0fff_ffff;
      factor = 64'd65536 - 64'(u);
      allotment = prev;
      if (r <= prev && c <= cur) kind = KIND_KEPT;
      else if (share == 0 && c != 0) kind = KIND_ZERO;
      else kind = KIND_RULE;
      return !((prev << 16) < r * factor || (cur << 16) < c * factor);
    endfunction

    function void check_verdicts();
      longint unsigned epoch     [FLOWS];
      longint unsigned ct        [FLOWS];
      longint unsigned cprev     [FLOWS];
      bit       [13:0] flow      [FLOWS];
      int              seen      [4][FLOWS];
      int              reached   [4][FLOWS];
      int              checked;
      int              at_edge   [FLOWS];
      int              admitted;
      int              mismatches;
      int              index     [bit [63:0]];
      foreach (sigs[f]) begin
        index[sigs[f]] = f;
        epoch[f] = 0;
        ct[f] = 0;
        cprev[f] = 0;
        at_edge[f] = 0;
      end
      check(sampled.samples.size() == stim.log.size(), "LFSR samples out of step with the verdict log");

      foreach (stim.log[i]) begin
        review_verdict_t v;
        floor_kind_e     kind;
        int              f;
        int              g;
        int              j;
        int              kc;
        int              kp;
        bit              admit;
        longint unsigned aprev;
        v = stim.log[i];
        if (v.cls != CLS || !index.exists(v.sig)) continue;
        f = index[v.sig];
        j = window_at(v.acc);
        g = gen_at(v.acc);
        if (j >= WINDOWS || (j == 0 && f != 1 && f != 6)) begin
          fail($sformatf("flow %0d sent in %0d, outside the planned windows", f, v.acc));
          continue;
        end

        // rollover of the flow's own record
        if (64'(j) == epoch[f]) ct[f] = (ct[f] + 64'(v.len) > 64'h0fff_ffff) ? 64'h0fff_ffff : ct[f] + 64'(v.len);
        else begin
          cprev[f] = (64'(j) == epoch[f] + 1) ? ct[f] : 0;
          ct[f] = 64'(v.len);
        end
        epoch[f] = 64'(j);
        if (j == 0) continue;

        kc = int'(banks[window_gen[j]].k) - 14;
        kp = int'(banks[window_gen[j-1]].k) - 14;
        admit = rule(banks[g], f + 1, share_of[g], kc, kp, cprev[f], ct[f], sampled.samples[i], kind, aprev);
        if (cprev[f] != 0 && cprev[f] == aprev) at_edge[f]++;
        if (v.shared || (seen[g][f] + reached[g][f] != 0 && v.flow != flow[f]))
          fail($sformatf("flow %0d accepted in %0d charged to %0h shared %0b", f, v.acc, v.flow, v.shared));
        flow[f] = v.flow;
        seen[g][f]++;
        if (kind == intent[g][f]) reached[g][f]++;
        checked++;
        if (v.admit) admitted++;
        if (v.admit != admit) begin
          mismatches++;
          if (mismatches <= 5)
            fail($sformatf(
                 "flow %0d (profile %0d, generation %0d) accepted in %0d: admit %0b, the rule gives %0b (R %0d C %0d kc %0d kp %0d u %0d)",
                 f, f + 1, g, v.acc, v.admit, admit, cprev[f], ct[f], kc, kp, sampled.samples[i]));
        end
      end

      // every flow reached its planned case in every verdict of a generation
      for (int g = 1; g <= 3; g++)
      for (int f = 0; f < FLOWS; f++) begin
        check(seen[g][f] != 0, $sformatf("flow %0d sent nothing in generation %0d", f, g));
        if (intent[g][f] != KIND_RULE)
          check(reached[g][f] == seen[g][f], $sformatf(
                "flow %0d in generation %0d: %0d of %0d verdicts in the planned case %s", f, g,
                reached[g][f], seen[g][f], intent[g][f].name()));
      end
      check(mismatches == 0, $sformatf("%0d verdicts of the test flows differ from the drop rule", mismatches));
      check(at_edge[1] >= 60 && at_edge[6] >= 24, $sformatf(
            "R equal to Aprev in %0d verdicts of flow 1 and %0d of flow 6", at_edge[1], at_edge[6]));
      $display("reconfig_floor_weight: %0d verdicts of the test flows, %0d admitted", checked, admitted);
    endfunction

    virtual task body();
      brc_afd_stim_pool pool;
      bit        [31:0] status;
      bit        [63:0] built     [$];
      longint unsigned  b;

      share_of[0] = 0;
      share_of[1] = 24'h01_2345;
      // with a weight of 0xFFFF this share gives 2^28 + 4,095 bytes, above the saturation of both allotments
      share_of[2] = 24'h80_0100;
      share_of[3] = 24'h01_2345;
      window_gen = '{0, 1, 1, 2, 3, 3};
      for (int g = 1; g <= 3; g++) banks[g] = settings(g);
      starts[0] = 0;
      for (int j = 0; j < WINDOWS; j++) starts[j+1] = starts[j] + (64'd1 << banks[window_gen[j]].k);

      // case each flow must reach in every verdict of a generation
      foreach (intent[g, f]) intent[g][f] = KIND_RULE;
      intent[1][0] = KIND_ZERO;
      intent[1][1] = KIND_KEPT;
      intent[1][2] = KIND_KEPT;
      intent[1][4] = KIND_KEPT;
      intent[1][6] = KIND_KEPT;
      intent[2][0] = KIND_KEPT;
      intent[2][1] = KIND_ZERO;
      intent[2][2] = KIND_KEPT;
      intent[2][3] = KIND_KEPT;
      intent[2][4] = KIND_ZERO;
      intent[2][5] = KIND_KEPT;
      intent[2][6] = KIND_KEPT;
      intent[2][7] = KIND_KEPT;
      intent[3][0] = KIND_ZERO;
      intent[3][1] = KIND_KEPT;
      intent[3][2] = KIND_KEPT;
      intent[3][4] = KIND_KEPT;
      intent[3][6] = KIND_KEPT;
      intent[3][7] = KIND_KEPT;

      for (int f = 0; f < FLOWS; f++) begin
        sets[f] = reserve_set();
        sigs_in_set(TB_KEY_RESET, sets[f], 1, built);
        sigs[f] = built[f];
      end
      pool = make_background(300, 8'hfb, 100);
      pool.enabled = 0;
      sampled = new(env);
      sampled.background = pool;
      plan = sampled;
      stim = sampled;
      set_stim(sampled);

      wait_t0();
      write_bank(banks[1], 1);
      request_commit(1, b);
      check(b + 1 == starts[1], "first window mirror out of step");
      wait_init_done();
      for (int f = 0; f < FLOWS; f++) begin
        command(TB_OP_INSTALL, sigs[f], CLS, 4'(f + 1), 1, 0, status);
        check(status[1] && !status[2] && status[29:16] == {2'd0, sets[f]}, $sformatf(
              "install of flow %0d: status 0x%08h", f, status));
      end
      check(env.boundaries.size() == 0, "installs not done in the first window");
      check(env.tcycle + 100 < starts[0] + 8192, "installs not done before the traffic of window 0");
      for (int j = 0; j < WINDOWS; j++) plan_window(j);

      // flow 0 in every cycle from b-8 to b+8 of the two later commits, where its allotment turns
      // from zero to the largest floor and back
      for (int j = 3; j <= 4; j++)
      for (int i = -8; i <= 8; i++) plan.send(starts[j] - 1 + 64'(i), sigs[0], CLS, length());
      pool.enabled = 1;

      // the second generation takes windows 3, the third windows 4 and 5
      wait_commit(1);
      wait_until(starts[2] + 100);
      write_bank(banks[2], 1);
      request_commit(2, b);
      check(b + 1 == starts[3], "second commit not at the end of window 2");
      wait_commit(2);
      wait_cycles(20);
      write_bank(banks[3], 1);
      request_commit(3, b);
      check(b + 1 == starts[4], "third commit not at the end of window 3");
      wait_commit(3);
      wait_until(starts[WINDOWS] - 20);
      pool.enabled = 0;
      wait_cycles(TB_LATENCY + 4);
      check(!plan.busy(), "planned descriptors left over");
      for (int j = 1; j < WINDOWS; j++)
      check(env.boundaries.size() >= j && env.boundaries[j-1] == starts[j] - 1, $sformatf(
            "window %0d did not end in %0d", j - 1, starts[j] - 1));

      check_verdicts();
      check_planned("flow 0 around the commits");
      for (int j = 3; j <= 4; j++) begin
        int at_index[longint unsigned];
        foreach (stim.log[i]) if (stim.log[i].sig == sigs[0]) at_index[stim.log[i].acc] = i;
        for (int i = -8; i <= 8; i++) begin
          longint unsigned t;
          t = starts[j] - 1 + 64'(i);
          if (!at_index.exists(t)) continue;
          check(stim.log[at_index[t]].admit == ((i > 0) == (j == 3)), $sformatf(
                "flow 0 accepted in b%s%0d of the commit in %0d: admit %0b", (i < 0) ? "" : "+", i,
                starts[j] - 1, stim.log[at_index[t]].admit));
        end
      end
      for (int f = 0; f < FLOWS; f++) begin
        bit own;
        check_counts(sigs[f], CLS, starts[0], $sformatf("flow %0d at the end", f), own);
        check(own, $sformatf("flow %0d not charged to one way of its own", f));
      end
      final_checks();
    endtask
  endclass

  // one register of the map with the value the test expects from it
  typedef struct {
    bit [11:0] addr;
    bit [31:0] value;
    bit [31:0] mask;
    string     name;
  } reg_expect_t;

  // All eight classes loaded at once with their own thresholds, limits and queue depths that change
  // every cycle. Every readable register is read under this traffic, AR back to back, the counters
  // through snapshots, and every kind of refused access is tried.
  class test_classes_apb extends reconfig_test;
    brc_afd_rng      depth_rng;
    bit              depth_on;
    longint unsigned commit_w   [int];
    int              snapshots;
    longint unsigned last_admitted[8];
    longint unsigned last_dropped [8];
    int              ar_changes;
    int              refused;

    function new();
      super.new("reconfig_classes_apb");
    endfunction

    virtual function longint unsigned budget();
      return 180_000;
    endfunction

    function gen_bank settings(int g);
      gen_bank b;
      b = new();
      b.k = 14;
      b.tupd = (g == 1) ? 64 : 40;
      for (int c = 0; c < 8; c++) begin
        int x;
        x = (c + 3 * g) % 8;
        b.qmin[c] = 24'h00_2000 * 24'(x + 1);
        b.qmax[c] = b.qmin[c] * 24'd4;
        b.armin[c] = 24'h00_1000 * 24'(x + 1);
        b.armax[c] = 24'h10_0000 + 24'h08_0000 * 24'(x);
        b.ctrl[c] = {8'h0, 4'(x % 4), 4'((x + 1) % 16), 4'h0, 4'(2 + x % 3), 4'(2 + x % 5), 4'(3 + x % 4)};
      end
      for (int p = 0; p < 16; p++) begin
        b.weight[p] = 16'h0040 + 16'(48 * ((p + g) % 16));
        b.floor[p] = 21'(500 * ((p + 2 * g) % 16));
      end
      return b;
    endfunction

    // each class swings between half its QMIN and twice its QMAX, with noise in every cycle
    task drive_depths();
      forever begin
        tick();
        if (!depth_on) continue;
        for (int c = 0; c < 8; c++) begin
          gen_bank         b;
          longint unsigned base;
          longint unsigned noise;
          b = banks[gen_at(env.tcycle)];
          base = ((env.tcycle / (1200 + 64'(150 * c))) % 2 == 0) ? 64'(b.qmin[c]) / 2 : 64'(b.qmax[c]) * 2;
          noise = 64'(depth_rng.below(int'(b.qmin[c]) / 2));
          env.q_force_value[c] = 24'(base + noise);
        end
      end
    endtask

    // counters of class c from the verdict log, for the descriptors accepted by cycle last
    function void tally(int c, longint unsigned last, output longint unsigned counts[4]);
      foreach (counts[i]) counts[i] = 0;
      foreach (stim.log[i]) begin
        if (stim.log[i].cls != 3'(c) || stim.log[i].acc > last) continue;
        if (stim.log[i].admit) begin
          counts[0]++;
          counts[1] += 64'(stim.log[i].len);
        end else begin
          counts[2]++;
          counts[3] += 64'(stim.log[i].len);
        end
      end
    endfunction

    task snapshot(int c);
      int              id;
      bit              err;
      bit [31:0]       data;
      bit [31:0]       words[8];
      longint unsigned w;
      longint unsigned counts[4];
      longint unsigned seen[4];
      id = env.apb_post(1, TB_SNAP_CTRL, 32'(c));
      for (int i = 0; i < 8; i++) void'(env.apb_post(0, TB_SNAP_BASE + 12'(4 * i), 0));
      apb_wait(id, err, data);
      check(!err, "SNAP_CTRL write refused");
      w = env.apb_rsp[id].complete_cycle;
      for (int i = 0; i < 8; i++) begin
        apb_wait(id + 1 + i, err, words[i]);
        check(!err, "SNAP read refused");
      end
      tally(c, w - TB_LATENCY, counts);
      seen[0] = 64'({words[1][7:0], words[0]});
      seen[1] = 64'({words[3][15:0], words[2]});
      seen[2] = 64'({words[5][7:0], words[4]});
      seen[3] = 64'({words[7][15:0], words[6]});
      for (int i = 0; i < 4; i++)
        check(seen[i] == counts[i], $sformatf(
              "snapshot of class %0d in %0d: counter %0d is %0d, the verdicts accepted by %0d give %0d", c, w,
              i, seen[i], w - TB_LATENCY, counts[i]));
      last_admitted[c] = counts[0];
      last_dropped[c] = counts[2];
      snapshots++;
    endtask

    // every readable register, with the value the specification and the writes give
    function void register_map(gen_bank shadow, ref reg_expect_t list[$]);
      list.delete();
      list.push_back('{TB_ID, TB_ID_VALUE, '1, "ID"});
      list.push_back('{TB_COMMIT, 0, '1, "COMMIT"});
      list.push_back('{TB_FLUSH, 0, '1, "FLUSH"});
      list.push_back('{TB_LFSR_SEED, 32'h0000_ace1, '1, "LFSR_SEED"});
      list.push_back('{TB_AGE_LIMIT, 32'(TB_AGE_RESET), '1, "AGE_LIMIT"});
      list.push_back('{TB_SCRUB_CFG, 32'(TB_SCRUB_MAX), '1, "SCRUB_CFG"});
      list.push_back('{TB_HASH_KEY_LO, TB_KEY_RESET[31:0], '1, "HASH_KEY_LO"});
      list.push_back('{TB_HASH_KEY_HI, TB_KEY_RESET[63:32], '1, "HASH_KEY_HI"});
      list.push_back('{TB_SNAP_CTRL, 0, '1, "SNAP_CTRL"});
      for (bit [11:0] a = TB_CMD_SIG_LO; a <= TB_CMD_RES_CPREV; a += 4)
        list.push_back('{a, 0, '1, $sformatf("CMD word 0x%03h", a)});
      list.push_back('{TB_WIN_CFG, 32'(shadow.k), '1, "WIN_CFG"});
      list.push_back('{TB_TUPD_CFG, 32'(shadow.tupd), '1, "TUPD_CFG"});
      for (int c = 0; c < 8; c++) begin
        list.push_back('{cls_reg(c, TB_CLS_QMIN), 32'(shadow.qmin[c]), '1, $sformatf("CLS_QMIN[%0d]", c)});
        list.push_back('{cls_reg(c, TB_CLS_QMAX), 32'(shadow.qmax[c]), '1, $sformatf("CLS_QMAX[%0d]", c)});
        list.push_back('{cls_reg(c, TB_CLS_ARMIN), 32'(shadow.armin[c]), '1, $sformatf("CLS_ARMIN[%0d]", c)});
        list.push_back('{cls_reg(c, TB_CLS_ARMAX), 32'(shadow.armax[c]), '1, $sformatf("CLS_ARMAX[%0d]", c)});
        list.push_back('{cls_reg(c, TB_CLS_CTRL), shadow.ctrl[c] & 32'h00ff_0fff, '1, $sformatf("CLS_CTRL[%0d]", c)});
      end
      for (int p = 0; p < 16; p++) begin
        list.push_back('{prof_reg(p, 0), 32'(shadow.weight[p]), '1, $sformatf("PROF_WEIGHT[%0d]", p)});
        list.push_back('{prof_reg(p, 1), 32'(shadow.floor[p]), '1, $sformatf("PROF_FLOOR[%0d]", p)});
      end
    endfunction

    // STATUS and AR_STATUS of the cycle e in which the read was carried out
    function void check_dynamic(bit [11:0] addr, bit [31:0] data, longint unsigned e, int g_pending,
                                string what);
      int g;
      g = gen_at(e);
      if (addr == TB_STATUS) begin
        bit [31:0] want;
        longint unsigned epoch;
        epoch = 0;
        foreach (env.boundaries[i]) if (env.boundaries[i] < e) epoch++;
        want = 32'(pending_at(e, commit_w.exists(g_pending) ? commit_w[g_pending] : 0, g_pending)) << 1;
        want[15:8] = 8'(g);
        want = want | (32'(epoch % (64'd1 << TB_EPOCH_W)) << 16);
        check(data == want, $sformatf("%s: STATUS read in %0d is 0x%08h, expected 0x%08h", what, e, data, want));
      end else begin
        int c;
        c = int'(addr[4:2]);
        check(data[31:24] == 0 && data[23:0] >= banks[g].armin[c] && data[23:0] <= banks[g].armax[c], $sformatf(
              "%s: AR_STATUS[%0d] read in %0d is 0x%06h, outside 0x%06h to 0x%06h of generation %0d", what, c, e,
              data, banks[g].armin[c], banks[g].armax[c], g));
      end
    endfunction

    task read_everything(gen_bank shadow, int g_pending, string what);
      reg_expect_t     list[$];
      int              ids [$];
      bit [11:0]       dyn [$];
      int              dyn_ids[$];
      register_map(shadow, list);
      foreach (list[i]) ids.push_back(env.apb_post(0, list[i].addr, 0));
      dyn.push_back(TB_STATUS);
      for (int c = 0; c < 8; c++) dyn.push_back(TB_AR_STATUS + 12'(4 * c));
      foreach (dyn[i]) dyn_ids.push_back(env.apb_post(0, dyn[i], 0));
      foreach (list[i]) begin
        bit        err;
        bit [31:0] data;
        apb_wait(ids[i], err, data);
        check(!err && (data & list[i].mask) == (list[i].value & list[i].mask), $sformatf(
              "%s: %s read 0x%08h pslverr %0b, expected 0x%08h", what, list[i].name, data, err, list[i].value));
      end
      foreach (dyn[i]) begin
        bit        err;
        bit [31:0] data;
        apb_wait(dyn_ids[i], err, data);
        check(!err, $sformatf("%s: read of 0x%03h refused", what, dyn[i]));
        check_dynamic(dyn[i], data, env.apb_rsp[dyn_ids[i]].complete_cycle - 1, g_pending, what);
      end
    endtask

    // AR of class c read back to back: a change needs a visit of the class or a commit between reads
    task ar_burst(int c, string what);
      int              ids[$];
      bit       [31:0] last;
      longint unsigned last_e;
      for (int i = 0; i < 16; i++) ids.push_back(env.apb_post(0, TB_AR_STATUS + 12'(4 * c), 0));
      foreach (ids[i]) begin
        bit              err;
        bit       [31:0] data;
        longint unsigned e;
        apb_wait(ids[i], err, data);
        e = env.apb_rsp[ids[i]].complete_cycle - 1;
        check(!err, "AR_STATUS read refused");
        check_dynamic(TB_AR_STATUS + 12'(4 * c), data, e, 0, what);
        if (i != 0 && data != last) begin
          bit allowed;
          allowed = 0;
          for (longint unsigned t = last_e; t < e; t++)
          if (t % 8 == 64'(c) || gen_at(t + 1) != gen_at(t)) allowed = 1;
          check(allowed, $sformatf("%s: AR of class %0d changed from 0x%06h in %0d to 0x%06h in %0d without a visit",
                                   what, c, last, last_e, data, e));
          ar_changes++;
        end
        last = data;
        last_e = e;
      end
    endtask

    task refuse(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb, string what);
      bit        err;
      bit [31:0] rdata;
      int        id;
      id = env.apb_post(write, addr, data, strb);
      apb_wait(id, err, rdata);
      check(err && rdata == 0, $sformatf("%s: %s of 0x%03h completed with pslverr %0b prdata 0x%08h", what,
                                          write ? "write" : "read", addr, err, rdata));
      refused++;
    endtask

    // refused accesses under traffic; none of them may change a register
    task refusals(gen_bank shadow, int round);
      int c;
      c = round % 8;
      refuse(1, TB_ID, 32'h1234_5678, 4'hf, "read-only ID");
      refuse(1, TB_STATUS, 32'hffff_ffff, 4'hf, "read-only STATUS");
      refuse(1, TB_AR_STATUS + 12'(4 * c), 32'h00_0001, 4'hf, "read-only AR_STATUS");
      refuse(1, TB_SNAP_BASE + 12'(4 * c), 32'h0, 4'hf, "read-only SNAP");
      refuse(1, TB_CMD_STATUS, 32'h2, 4'hf, "read-only CMD_STATUS");
      refuse(0, cls_reg(c, 12'h014), 0, 4'hf, "reserved class word");
      refuse(1, cls_reg(c, 12'h018), 32'h5555_5555, 4'hf, "reserved class word");
      refuse(0, cls_reg(c, 12'h01c), 0, 4'hf, "reserved class word");
      refuse(1, cls_reg(c, TB_CLS_QMAX), 32'h00_0011, 4'b0111, "partial strobes");
      refuse(1, prof_reg(c, 1), 32'h00_0022, 4'b1110, "partial strobes");
      refuse(1, TB_WIN_CFG, 32'd13, 4'hf, "window below 2^14");
      refuse(1, TB_WIN_CFG, 32'd21, 4'hf, "window above 2^20");
      refuse(1, TB_TUPD_CFG, 32'd7, 4'hf, "update period below 8");
      refuse(1, TB_LFSR_SEED, 32'h8000_0000, 4'hf, "zero seed");
      refuse(1, TB_AGE_LIMIT, 32'd1, 4'hf, "age limit below 2");
      refuse(1, TB_SCRUB_CFG, 32'd3, 4'hf, "scrub period below 2^4");
      refuse(1, TB_CMD_CTRL, 32'd7, 4'hf, "command 7");
      refuse(0, 12'h108, 0, 4'hf, "unmapped word");
      refuse(1, 12'h3fc, 32'h1, 4'hf, "unmapped word");
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      longint unsigned  b;
      int               w_id;
      int               early_id;
      int               first_id;
      bit               err;
      bit        [31:0] data;

      depth_rng = new(seed * 13 + 5);
      for (int c = 0; c < 8; c++) env.q_force[c] = 1;
      banks[1] = settings(1);
      banks[2] = settings(2);
      pool = make_background(400, 8'hff, 100);
      pool.enabled = 0;
      make_stim(pool);
      fork
        drive_depths();
      join_none

      wait_t0();
      write_bank(banks[1], 1);
      request_commit(1, b);
      commit_w[1] = env.tcycle;
      wait_init_done();
      pool.enabled = 1;
      depth_on = 1;
      wait_commit(1);
      wait_cycles(20);

      // generation 1: the whole map, AR bursts, snapshots and refusals
      read_everything(banks[1], 1, "generation 1");
      for (int c = 0; c < 8; c++) ar_burst(c, "generation 1");
      for (int c = 0; c < 8; c++) snapshot(c);
      refusals(banks[1], 1);
      read_everything(banks[1], 1, "after the refusals");

      // a COMMIT write of 0 requests nothing
      w_id = env.apb_post(1, TB_COMMIT, 0);
      apb_wait(w_id, err, data);
      check(!err && !env.commit_pending, "COMMIT write of 0 refused or taken as a request");
      read_expect(TB_STATUS, 32'h0000_0100, 32'h0000_ff02);
      b = env.next_boundary();
      wait_until(b + 40);
      read_expect(TB_STATUS, 32'h0000_0100, 32'h0000_ff02);
      for (int c = 0; c < 8; c++) ar_burst(c, "window after a COMMIT of 0");

      // generation 2 under traffic, with refused writes while it is pending
      write_bank(banks[2], 1);
      read_everything(banks[2], 1, "shadow of generation 2");
      request_commit(2, b);
      commit_w[2] = env.tcycle;
      refuse(1, TB_COMMIT, 32'h0, 4'hf, "COMMIT of 0 while pending");
      refuse(1, TB_COMMIT, 32'h1, 4'hf, "COMMIT while pending");
      refuse(1, cls_reg(3, TB_CLS_ARMAX), 32'h00_0001, 4'hf, "shadow write while pending");
      refuse(1, prof_reg(5, 0), 32'h0, 4'hf, "shadow write while pending");
      refuse(1, TB_WIN_CFG, 32'd20, 4'hf, "shadow write while pending");
      write_expect(TB_SCRUB_CFG, 32'(TB_SCRUB_MAX));
      read_everything(banks[2], 2, "pending generation 2");
      wait_until(b - 20);
      for (int c = 0; c < 8; c++) ar_burst(c, "across the commit of generation 2");
      wait_commit(2);
      wait_until(b + 16);
      read_everything(banks[2], 2, "generation 2");
      for (int c = 0; c < 8; c++) snapshot(c);
      refusals(banks[2], 2);
      read_everything(banks[2], 2, "after the refusals of generation 2");

      wait_cycles(2000);
      for (int c = 0; c < 8; c++) ar_burst(c, "generation 2");

      // a commit requested in the first cycle that the one before allows, after one refused in b+11
      banks[3] = banks[2];
      banks[4] = banks[2];
      request_commit(3, b);
      commit_w[3] = env.tcycle;
      wait_commit(3);
      early_id = post_write_at(b + 12, TB_COMMIT, 1);
      first_id = post_write_at(b + 15, TB_COMMIT, 1);
      apb_wait(early_id, err, data);
      check(err, $sformatf("COMMIT carried out in b+11 of the commit in %0d not refused", b));
      apb_wait(first_id, err, data);
      check(!err && env.commit_pending, $sformatf("COMMIT carried out in b+14 of the commit in %0d refused", b));
      commit_at[4] = env.next_boundary();
      commit_w[4] = env.tcycle;
      check(commit_at[4] == b + 16384, "back-to-back commit not planned for the next boundary");
      read_everything(banks[4], 4, "commit of generation 4 pending");
      wait_commit(4);
      wait_cycles(20);
      read_everything(banks[4], 4, "generation 4");
      depth_on = 0;
      pool.enabled = 0;
      wait_cycles(TB_LATENCY + 4);
      check(snapshots == 16, $sformatf("%0d snapshots checked", snapshots));
      for (int c = 0; c < 8; c++)
      check(last_admitted[c] != 0 && last_dropped[c] != 0, $sformatf(
            "class %0d has %0d admitted and %0d dropped packets at its last snapshot", c, last_admitted[c],
            last_dropped[c]));
      check(ar_changes >= 16, $sformatf("AR changed only %0d times between reads", ar_changes));
      check(refused == 2 * 19 + 5, $sformatf("%0d refused accesses", refused));
      final_checks();
    endtask
  endclass

  // Classes 4 to 6 with empty queues and AR free to rise. Class 4 sends only flows of weight 0, which
  // never hold AR, class 5 only flows of weight 1/256 held by their floor, and class 6 nothing. A
  // commit then gives the profile of class 4 the weight of 1/256.
  class test_hold_floor extends reconfig_test;
    localparam bit [23:0] START_AR = 24'h00_8000;
    localparam bit [23:0] TOP_AR = 24'h10_0000;

    function new();
      super.new("reconfig_hold_floor");
    endfunction

    virtual function longint unsigned budget();
      return 140_000;
    endfunction

    function gen_bank settings(int g);
      gen_bank b;
      b = new();
      b.k = 14;
      b.tupd = 64;
      for (int c = 4; c < 7; c++) begin
        b.armin[c] = START_AR;
        b.armax[c] = (g == 1) ? START_AR : TOP_AR;
        b.ctrl[c] = 32'h0000_0645;
      end
      b.ctrl[4][19:16] = 4'd1;
      b.ctrl[5][19:16] = 4'd2;
      b.weight[1] = (g == 3) ? 16'h0001 : 16'h0000;
      b.floor[1] = 21'd1000;
      b.weight[2] = 16'h0001;
      b.floor[2] = 21'd1000;
      return b;
    endfunction

    // AR of classes 4 to 6 read every 400 cycles up to cycle stop
    task follow(longint unsigned stop, ref bit [23:0] seen[3][$], ref longint unsigned at[$]);
      while (env.tcycle + 400 < stop) begin
        int ids[3];
        wait_cycles(400);
        for (int c = 0; c < 3; c++) ids[c] = env.apb_post(0, TB_AR_STATUS + 12'(4 * (c + 4)), 0);
        for (int c = 0; c < 3; c++) begin
          bit        err;
          bit [31:0] data;
          apb_wait(ids[c], err, data);
          check(!err, "AR_STATUS read refused");
          seen[c].push_back(data[23:0]);
        end
        at.push_back(env.apb_rsp[ids[0]].complete_cycle - 1);
      end
    endtask

    // AR rising by at least one step between reads until it reaches the limit, and reaching it
    function void expect_rise(bit [23:0] values[$], longint unsigned at[$], int c, string what);
      foreach (values[i])
      if (i != 0 && values[i-1] != TOP_AR)
        check(values[i] > values[i-1], $sformatf("%s: AR of class %0d 0x%06h in %0d after 0x%06h in %0d", what, c,
                                                 values[i], at[i], values[i-1], at[i-1]));
      check(values.size() > 8 && values[values.size()-1] == TOP_AR, $sformatf(
            "%s: AR of class %0d does not reach ARMAX", what, c));
    endfunction

    virtual task body();
      brc_afd_stim_pool pool;
      longint unsigned  b;
      bit        [23:0] seen      [3][$];
      longint unsigned  at        [$];

      for (int c = 4; c < 7; c++) begin
        env.q_force[c] = 1;
        env.q_force_value[c] = 0;
      end
      for (int g = 1; g <= 3; g++) banks[g] = settings(g);
      pool = new(env.rng.next64());
      pool.add_random_flows(20, 8'h30);
      pool.load = 60;
      pool.enabled = 0;
      set_stim(pool);

      // the flows enter the table with the default profiles of generation 1
      wait_t0();
      write_bank(banks[1], 1);
      request_commit(1, b);
      wait_commit(1);
      pool.enabled = 1;
      wait_cycles(20);
      write_bank(banks[2], 1);
      request_commit(2, b);
      wait_commit(2);

      // generation 2: weight 0 holds nothing, a floor-held flow and an idle class let AR rise
      follow(commit_at[2] + 14000, seen, at);
      foreach (seen[0][i])
      check(seen[0][i] == START_AR, $sformatf(
            "AR of class 4 0x%06h in %0d, raised although its flows have weight 0 and it had traffic", seen[0][i],
            at[i]));
      expect_rise(seen[1], at, 5, "floor-held flows");
      expect_rise(seen[2], at, 6, "class without traffic");

      // generation 3: the flows of class 4 are held by their floor
      foreach (seen[c]) seen[c].delete();
      at.delete();
      write_bank(banks[3], 1);
      request_commit(3, b);
      follow(b, seen, at);
      foreach (seen[0][i])
      check(seen[0][i] == START_AR, $sformatf("AR of class 4 0x%06h in %0d, before the commit", seen[0][i], at[i]));
      wait_commit(3);
      foreach (seen[c]) seen[c].delete();
      at.delete();
      follow(commit_at[3] + 16384, seen, at);
      expect_rise(seen[0], at, 4, "floor-held profile after the commit");
      pool.enabled = 0;
      wait_cycles(TB_LATENCY + 4);
      check(env.n_drop != 0, "no drops of flows above their allotment");
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    test_commit_phase t_phase;
    test_floor_weight t_floor;
    test_classes_apb  t_classes;
    test_hold_floor   t_hold;
    case (name)
      "reconfig_commit_phase": begin
        t_phase = new();
        return t_phase;
      end
      "reconfig_floor_weight": begin
        t_floor = new();
        return t_floor;
      end
      "reconfig_classes_apb": begin
        t_classes = new();
        return t_classes;
      end
      "reconfig_hold_floor": begin
        t_hold = new();
        return t_hold;
      end
      default: return null;
    endcase
  endfunction
endpackage
