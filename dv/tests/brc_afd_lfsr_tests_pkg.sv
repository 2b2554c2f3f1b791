// the tests set the stimulus knobs, and the plan of the base class is only declared
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package brc_afd_lfsr_tests_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;

  typedef struct {
    bit [63:0]        sig;
    bit [13:0]        len;
    bit               admit;
    brc_afd_verdict_t pred;
  } lfsr_result_t;

  // the scoreboard compares every verdict with the model; these tests also keep the model's
  // record of each descriptor, taken in its acceptance cycle, to work out their own figures
  virtual class lfsr_stim extends brc_afd_stim;
    brc_afd_env       env;
    bit               on;
    brc_afd_verdict_t taken  [$];
    lfsr_result_t     results[$];

    function new(brc_afd_env test_env);
      env = test_env;
    endfunction

    pure virtual function bit plan(longint unsigned cycle, output bit [63:0] sig,
                                   output bit [2:0] cls, output bit [13:0] len);

    // called after the model has stepped the cycle just sampled
    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      sig = '0;
      cls = '0;
      len = '0;
      if (!env.in_reset && env.ports.desc_valid && env.ports.desc_ready) begin
        if (env.model.verdict_q.size() == 0 || env.model.verdict_q[$].accept_cycle != env.tcycle)
          env.error($sformatf("no model record of the descriptor accepted in %0d", env.tcycle));
        else taken.push_back(env.model.verdict_q[$]);
      end
      if (!on || env.in_reset) return 0;
      return plan(cycle, sig, cls, len);
    endfunction

    virtual function void on_verdict(longint unsigned cycle, bit [63:0] sig, bit [2:0] cls,
                                     bit [13:0] len, bit admit, bit shared, bit [13:0] flow);
      lfsr_result_t r;
      if (taken.size() == 0) begin
        env.error("verdict without a model record");
        return;
      end
      r.pred  = taken.pop_front();
      r.sig   = sig;
      r.len   = len;
      r.admit = admit;
      results.push_back(r);
    endfunction

    function int window_of(longint unsigned t);
      int n = 0;
      foreach (env.boundaries[i]) if (env.boundaries[i] < t) n++;
      return n;
    endfunction
  endclass

  // descriptors at chosen cycles
  class lfsr_stim_at extends lfsr_stim;
    bit [63:0] at_sig[longint unsigned];
    bit [ 2:0] at_cls[longint unsigned];
    bit [13:0] at_len[longint unsigned];

    function new(brc_afd_env test_env);
      super.new(test_env);
      on = 1;
    endfunction

    function void add(longint unsigned t, bit [63:0] sig, bit [2:0] cls, bit [13:0] len);
      at_sig[t] = sig;
      at_cls[t] = cls;
      at_len[t] = len;
    endfunction

    virtual function bit plan(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      sig = '0;
      cls = '0;
      len = '0;
      if (!at_sig.exists(cycle)) return 0;
      sig = at_sig[cycle];
      cls = at_cls[cycle];
      len = at_len[cycle];
      return 1;
    endfunction
  endclass

  // number of samples u out of 2^16 that drop a descriptor with these counts: drop_c holds for
  // 2^16 - u above Acur 2^16 / C, and drop_r for 2^16 - u above Aprev 2^16 / R
  function automatic longint unsigned drop_samples(brc_afd_verdict_t v);
    longint unsigned limit;
    longint unsigned worst;
    worst = 0;
    if (v.c != 0) begin
      limit = (64'(v.acur) << 16) / 64'(v.c);
      if (limit < 65536) worst = 65536 - limit;
    end
    if (v.r != 0) begin
      limit = (64'(v.aprev) << 16) / 64'(v.r);
      if (limit < 65536 && 65536 - limit > worst) worst = 65536 - limit;
    end
    return worst;
  endfunction

  // the rule for one sample
  function automatic bit rule_admit(brc_afd_verdict_t v, bit [16:0] factor);
    return !((64'(v.acur) << 16) < 64'(v.c) * 64'(factor) ||
             (64'(v.aprev) << 16) < 64'(v.r) * 64'(factor));
  endfunction

  function automatic real admit_chance(brc_afd_verdict_t v);
    return 1.0 - real'(drop_samples(v)) / 65536.0;
  endfunction

  virtual class lfsr_test extends brc_afd_test;
    function new(string test_name);
      super.new(test_name);
    endfunction

    // windows of 2^14 cycles and the AR of one class fixed, from the first commit on
    task fix_share(int c, bit [23:0] ar);
      set_window(14);
      write_expect(cls_reg(c, TB_CLS_ARMIN), 32'(ar));
      write_expect(cls_reg(c, TB_CLS_ARMAX), 32'(ar));
      write_expect(TB_COMMIT, 1);
      wait_init_done();
      while (env.gen == 0) tick();
    endtask
  endclass

  // equal flows in a fixed rotation, one descriptor per cycle, at a fixed AR
  class stim_rotation extends lfsr_stim;
    bit [63:0] flows[$];
    bit [13:0] size;
    int        position;
    int        left;

    function new(brc_afd_env test_env);
      super.new(test_env);
    endfunction

    virtual function bit plan(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      sig = flows[position];
      cls = 3'd0;
      len = size;
      if (left == 0) return 0;
      position = (position + 1) % flows.size();
      left--;
      return 1;
    endfunction
  endclass

  // Each flow offers 100 bytes a cycle against an allotment of (256 * 6553600) >> 11 = 819,200
  // bytes per 2^14 cycles, half its rate. 12,000 descriptors a flow put the binomial spread of its
  // admitted bytes near 1/sqrt(12000) = 0.91% of their mean.
  class test_lfsr_rotation extends lfsr_test;
    localparam bit [23:0] FIXED_AR = 24'd6553600;
    localparam int PER_FLOW = 12000;

    int rotation;

    function new();
      super.new("lfsr_rotation");
      if (!$value$plusargs("ROTATION=%d", rotation)) rotation = 15;
    endfunction

    virtual function longint unsigned budget();
      return 90_000 + longint'(rotation * PER_FLOW);
    endfunction

    virtual task body();
      stim_rotation stim;
      real          offered  [];
      real          admitted [];
      real          expected [];
      real          variance [];
      int           count    [];
      int           flow_of  [bit [63:0]];
      int           worst;
      real          worst_z;

      stim = new(env);
      for (int i = 0; i < rotation; i++) begin
        stim.flows.push_back(env.rng.next64());
        flow_of[stim.flows[i]] = i;
      end
      stim.size = 14'(100 * rotation);
      stim.left = rotation * PER_FLOW;
      set_stim(stim);

      wait_t0();
      fix_share(0, FIXED_AR);
      stim.on = 1;
      while (stim.results.size() < rotation * PER_FLOW) tick();

      offered = new[rotation];
      admitted = new[rotation];
      expected = new[rotation];
      variance = new[rotation];
      count = new[rotation];
      foreach (stim.results[k]) begin
        lfsr_result_t r;
        real          p;
        int           i;
        r = stim.results[k];
        i = flow_of[r.sig];
        p = admit_chance(r.pred);
        if (r.pred.shared) fail("a rotation flow fell back to its shared entry");
        count[i]++;
        offered[i] += real'(r.len);
        if (r.admit) admitted[i] += real'(r.len);
        expected[i] += real'(r.len) * p;
        variance[i] += real'(r.len) * real'(r.len) * p * (1.0 - p);
      end

      $display("rotation of %0d flows, %0d-byte descriptors, %0d each", rotation, stim.size,
               PER_FLOW);
      $display("%s", {"position descriptors offered admitted expected admitted/offered ",
                      "expected/offered admitted/expected spread z"});
      worst = 0;
      worst_z = 0.0;
      for (int i = 0; i < rotation; i++) begin
        real spread;
        real z;
        spread = $sqrt(variance[i]);
        z = (admitted[i] - expected[i]) / spread;
        $display("%8d %11d %7.0f %8.0f %8.1f %16.4f %16.4f %18.4f %6.4f %5.2f", i, count[i],
                 offered[i], admitted[i], expected[i], admitted[i] / offered[i],
                 expected[i] / offered[i], admitted[i] / expected[i], spread / expected[i], z);
        if (z < 0.0) z = -z;
        if (z > worst_z) begin
          worst_z = z;
          worst = i;
        end
        check(count[i] == PER_FLOW, $sformatf("flow %0d has %0d verdicts", i, count[i]));
        check(spread < 0.01 * expected[i], $sformatf(
              "flow %0d: spread %.4f of its expected admitted bytes, not under 1%%", i,
              spread / expected[i]));
        check(z <= 3.0, $sformatf(
              "position %0d of %0d: admitted %.0f bytes, expected %.1f, %.2f spreads away", i,
              rotation, admitted[i], expected[i], z));
      end
      $display("largest deviation %.2f spreads at position %0d", worst_z, worst);
    endtask
  endclass

  // A descriptor above its allotment with u = 0 must be dropped, because its factor 2^16 - u is
  // 2^16. Class 3 runs at AR = 800000, so Acur = (256 * 800000) >> 11 = 100,000 bytes, and ten
  // descriptors of 10,000 bytes and one of 1 byte end one byte above it, where only u = 0 drops.
  class test_lfsr_zero_sample extends lfsr_test;
    localparam bit [23:0] FIXED_AR = 24'd800000;

    typedef struct {
      bit [30:0] seed;
      bit        exp_admit;
      bit        zero;
    } zero_case_t;

    function new();
      super.new("lfsr_zero_sample");
    endfunction

    virtual function longint unsigned budget();
      return 160_000;
    endfunction

    virtual task body();
      lfsr_stim_at      stim;
      bit        [63:0] flow;
      zero_case_t       cases     [4];
      longint unsigned  marked    [4];
      bit               err;

      stim = new(env);
      set_stim(stim);
      flow = env.rng.next64();
      cases[0] = '{31'h0001_0000, 0, 1};
      cases[1] = '{31'h7fff_0000, 0, 1};
      cases[2] = '{31'h0000_ffff, 1, 0};
      cases[3] = '{31'h0001_0000, 0, 1};

      wait_t0();
      fix_share(3, FIXED_AR);

      // one case in each window, the first with R of zero and the others with R one byte above
      // Aprev
      foreach (cases[n]) begin
        longint unsigned w;
        wait_window(window_index() + 1);
        w = env.tcycle + 2000;
        for (int i = 0; i < 10; i++) stim.add(w - 400 + 20 * i, flow, 3'd3, 14'd10000);
        stim.add(w, flow, 3'd3, 14'd1);
        marked[n] = w;
        write_at(w, TB_LFSR_SEED, 32'(cases[n].seed), err);
        check(!err, $sformatf("LFSR_SEED write of 0x%08h refused", cases[n].seed));
      end
      wait_window(window_index() + 1);
      while (stim.results.size() < 44) tick();

      foreach (cases[n]) begin
        lfsr_result_t r;
        bit           found = 0;
        foreach (stim.results[k]) begin
          if (stim.results[k].pred.accept_cycle == marked[n]) begin
            r = stim.results[k];
            found = 1;
          end
        end
        if (!found) begin
          fail($sformatf("no verdict for the descriptor planned in %0d", marked[n]));
          continue;
        end
        $display("case %0d: seed 0x%08h u %0d r %0d c %0d aprev %0d acur %0d admit %0b", n,
                 cases[n].seed, r.pred.u, r.pred.r, r.pred.c, r.pred.aprev, r.pred.acur, r.admit);
        check(r.pred.u == cases[n].seed[15:0] && r.pred.c == 28'd100001 &&
              r.pred.acur == 28'd100000, $sformatf(
              "case %0d: u %0d c %0d acur %0d, not the planned sample", n, r.pred.u, r.pred.c,
              r.pred.acur));
        check(r.admit == cases[n].exp_admit &&
              r.admit == rule_admit(r.pred, 17'h10000 - 17'(r.pred.u)),
              $sformatf("case %0d: seed 0x%08h, verdict admit %0b, the rule gives %0b", n,
                        cases[n].seed, r.admit, cases[n].exp_admit));
        check(rule_admit(r.pred, 17'd65535), $sformatf("case %0d is dropped for u = 1 too", n));
        if (cases[n].zero)
          check(rule_admit(r.pred, 17'd0), $sformatf(
                "case %0d would be dropped with a 16-bit factor too", n));
      end
    endtask
  endclass

  // One flow in every cycle. A descriptor of 1,004 bytes in the first cycle of every 1/256 of the
  // window and of zero bytes in the others gives, from AR = 2048000 and weight 1, R = 257,024
  // against Aprev = 256,000 from the second window on, which drops every descriptor for 262 of
  // the 65,536 samples, about 1/250.
  class stim_drop_pairs extends lfsr_stim;
    bit [63:0] flow;
    int        left;
    bit        started;

    function new(brc_afd_env test_env);
      super.new(test_env);
    endfunction

    virtual function bit plan(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      longint unsigned step;
      sig = flow;
      cls = 3'd1;
      len = '0;
      if (left == 0 || (!started && env.win_count != 0)) return 0;
      started = 1;
      step = 64'd1 << (env.win_k - 8);
      len = (env.win_count % step == 0) ? 14'd1004 : 14'd0;
      left--;
      return 1;
    endfunction
  endclass

  class test_lfsr_drop_pairs extends lfsr_test;
    localparam bit [23:0] FIXED_AR = 24'd2048000;
    localparam int DESCRIPTORS = 150_000;
    localparam int FIRST_WINDOW = 16384;

    function new();
      super.new("lfsr_drop_pairs");
    endfunction

    virtual function longint unsigned budget();
      return 300_000;
    endfunction

    virtual task body();
      stim_drop_pairs stim;
      int             drops;
      int             above;
      int             pairs     [5];
      int             trials    [5];
      real            rate;
      real            rule_rate;
      bit             dropped   [];

      stim = new(env);
      stim.flow = env.rng.next64();
      stim.left = FIRST_WINDOW + DESCRIPTORS;
      set_stim(stim);

      wait_t0();
      fix_share(1, FIXED_AR);
      stim.on = 1;
      while (stim.results.size() < FIRST_WINDOW + DESCRIPTORS) tick();
      expect_no_forced("lfsr_drop_pairs");

      // the first window, with R of zero, is left out
      dropped = new[DESCRIPTORS];
      rule_rate = 0.0;
      drops = 0;
      above = 0;
      foreach (pairs[j]) begin
        pairs[j]  = 0;
        trials[j] = 0;
      end
      foreach (stim.results[k]) begin
        lfsr_result_t r;
        int           part;
        r = stim.results[k];

        // windows of 2^14 cycles start at multiples of 2^14 after the commit
        part = int'((r.pred.accept_cycle % 64'd16384) >> 6);
        if (r.pred.c != 28'(1004 * (part + 1)) || r.pred.shared) begin
          fail($sformatf("descriptor %0d: c %0d in 1/256 %0d, the stimulus is out of step", k,
                         r.pred.c, part));
          break;
        end
        if (k < FIRST_WINDOW) continue;
        dropped[k-FIRST_WINDOW] = !r.admit;
        if (!r.admit) drops++;
        if (r.pred.r == 28'd257024 && r.pred.aprev == 28'd256000) above++;
        rule_rate += 1.0 - admit_chance(r.pred);
      end
      rate = real'(drops) / real'(DESCRIPTORS);
      rule_rate = rule_rate / real'(DESCRIPTORS);
      $display("%0d descriptors, %0d with R above Aprev, %0d drops, drop rate %.6f, rule %.6f",
               DESCRIPTORS, above, drops, rate, rule_rate);
      check(drops >= 300, $sformatf("only %0d drops", drops));
      check(above == DESCRIPTORS, $sformatf("%0d of %0d descriptors with R = 257,024 above Aprev",
                                            above, DESCRIPTORS));

      for (int j = 1; j <= 4; j++) begin
        real conditional;
        real sigma;
        for (int k = 0; k + j < DESCRIPTORS; k++) begin
          if (dropped[k]) begin
            trials[j]++;
            if (dropped[k+j]) pairs[j]++;
          end
        end
        conditional = real'(pairs[j]) / real'(trials[j]);
        sigma = $sqrt(rate * (1.0 - rate) / real'(trials[j]));
        $display("j %0d: %0d drops followed by a drop in %0d, conditional rate %.6f, %.2f sigma", j,
                 trials[j], pairs[j], conditional, (conditional - rate) / sigma);
        check(conditional <= rate + 4.0 * sigma && conditional >= rate - 4.0 * sigma, $sformatf(
              "a drop follows a drop %0d descriptors later at %.6f, against %.6f with sigma %.6f",
              j, conditional, rate, sigma));
      end
    endtask
  endclass

  // X halves its rate inside a window while the averaged queue of class 2 is below QMIN, so its
  // R stays above Aprev while its C stays within Acur, and doubles it in the next window, where
  // its C passes Acur about halfway; class 3 holds two flows at half their share, and class 5
  // sends one descriptor in the first window of the test only
  class stim_held extends lfsr_stim;
    bit [63:0] halving;
    bit [63:0] light   [2];
    bit [63:0] once;
    int        first;

    function new(brc_afd_env test_env);
      super.new(test_env);
    endfunction

    virtual function bit plan(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      int              window;
      longint unsigned p;
      longint unsigned period;
      window = int'(env.boundaries.size()) - first;
      p = env.win_count;
      period = (window == 0) ? 19 : ((window == 1) ? 38 : 10);
      len = 14'd1500;
      if (p % period == 0) begin
        sig = halving;
        cls = 3'd2;
        return 1;
      end
      if (window == 0 && p == 101) begin
        sig = once;
        cls = 3'd5;
        len = 14'd100;
        return 1;
      end
      cls = 3'd3;
      sig = light[(p % 46 == 7) ? 0 : 1];
      return p % 46 == 7 || p % 46 == 30;
    endfunction
  endclass

  // TUPD_CFG = 8, increase shift 10, average shift 0 and ARMAX 0xffffff for classes 2, 3 and 5
  class test_held_flag_rise extends brc_afd_test;
    localparam int CLASSES[3] = '{2, 3, 5};

    typedef struct {
      int              window;
      longint unsigned position;
      bit [23:0]       ar[3];
    } ar_read_t;

    function new();
      super.new("held_flag_rise");
    endfunction

    virtual function longint unsigned budget();
      return 150_000;
    endfunction

    task read_ars(int first, ref ar_read_t reads[$]);
      ar_read_t  a;
      bit [31:0] data;
      a.window = int'(env.boundaries.size()) - first;
      a.position = env.win_count;
      foreach (CLASSES[i]) begin
        read_reg(TB_AR_STATUS + 12'(4 * CLASSES[i]), data);
        a.ar[i] = data[23:0];
      end
      reads.push_back(a);
    endtask

    virtual task body();
      stim_held        stim;
      ar_read_t        reads        [$];
      int              first;
      int              rising;
      int              halved_over;
      int              halved_drops;
      int              doubled_held;
      bit       [23:0] settled      [3];
      bit       [23:0] last         [3];

      stim = new(env);
      stim.halving = env.rng.next64();
      stim.light[0] = env.rng.next64();
      stim.light[1] = env.rng.next64();
      stim.once = env.rng.next64();
      set_stim(stim);

      wait_t0();
      set_window(14);
      write_expect(TB_TUPD_CFG, 8);
      foreach (CLASSES[i]) begin
        write_expect(cls_reg(CLASSES[i], TB_CLS_ARMAX), 32'h00ff_ffff);
        write_expect(cls_reg(CLASSES[i], TB_CLS_CTRL), 32'h0000_004a);
        env.q_force[CLASSES[i]] = 1;
        env.q_force_value[CLASSES[i]] = 24'h0;
      end
      env.q_force_value[2] = 24'h00_8000;
      write_expect(TB_COMMIT, 1);
      wait_init_done();
      while (env.gen == 0) tick();
      first = int'(env.boundaries.size());
      stim.first = first;
      stim.on = 1;

      // window 0 of the test: class 2 between the thresholds
      while (int'(env.boundaries.size()) == first) begin
        read_ars(first, reads);
        wait_cycles(400);
      end

      // window 1: X halved, class 2 below QMIN from position 1,024
      while (env.win_count < 1024) tick();
      env.q_force_value[2] = 24'h0;
      while (env.win_count < 16000) begin
        read_ars(first, reads);
        wait_cycles(300);
      end
      wait_window(64'(first + 2));

      // window 2: X doubled, with AR_STATUS read back to back over its first steps
      while (env.win_count < 600) read_ars(first, reads);
      while (env.win_count < 16000) begin
        read_ars(first, reads);
        wait_cycles(300);
      end
      stim.on = 0;

      // AR of classes 3 and 5 from position 200 of window 0 to the end of window 1, and of class 2
      // from position 1,200 of window 1 to position 600 of window 2, with no flow held and traffic
      // seen
      foreach (settled[i]) settled[i] = 0;
      rising = 0;
      foreach (reads[n]) begin
        for (int i = 0; i < 3; i++) begin
          bit counts;
          counts = (i == 0) ? ((reads[n].window == 1 && reads[n].position >= 1200) ||
                               (reads[n].window == 2 && reads[n].position < 600)) :
              ((reads[n].window == 0 && reads[n].position >= 200) || reads[n].window == 1 ||
               (i == 1 && reads[n].window == 2));
          if (!counts) continue;
          if (settled[i] == 0) settled[i] = reads[n].ar[i];
          check(reads[n].ar[i] == settled[i], $sformatf(
                "AR of class %0d 0x%06h in window %0d at %0d, 0x%06h before, with no flow held",
                CLASSES[i], reads[n].ar[i], reads[n].window, reads[n].position, settled[i]));
        end
        if (reads[n].window == 2 && n > 0 && reads[n].ar[0] > reads[n-1].ar[0]) rising++;
        if (reads[n].window == 2) last = reads[n].ar;
      end
      foreach (settled[i]) check(settled[i] != 0, $sformatf("no AR of class %0d read", CLASSES[i]));
      check(rising > 0 && last[0] > settled[0], $sformatf(
            "AR of class 2 did not rise with X held: 0x%06h after 0x%06h", last[0], settled[0]));
      check(last[2] > settled[2], $sformatf(
            "AR of class 5 did not rise after a window without traffic: 0x%06h after 0x%06h",
            last[2], settled[2]));

      // the case really occurred: X above Aprev and not held all through the halved window, where
      // drop_r still applies
      halved_over = 0;
      halved_drops = 0;
      doubled_held = 0;
      foreach (stim.results[k]) begin
        lfsr_result_t r;
        int           window;
        r = stim.results[k];
        if (r.sig != stim.halving) continue;
        window = stim.window_of(r.pred.accept_cycle) - first;
        if (window == 1 && r.pred.r > r.pred.aprev && !r.pred.hold) halved_over++;
        if (window == 1 && !r.admit) halved_drops++;
        if (window == 2 && r.pred.hold) doubled_held++;
      end
      $display("halved window: %0d descriptors of X above Aprev and not held, %0d dropped",
               halved_over, halved_drops);
      $display("doubled window: %0d held; AR of class 2 0x%06h to 0x%06h in %0d rises seen",
               doubled_held, settled[0], last[0], rising);
      $display("AR of class 3 0x%06h; class 5 0x%06h, then 0x%06h after a window without traffic",
               settled[1], settled[2], last[2]);
      check(halved_over > 400 && halved_drops > 0, $sformatf(
            "halved window: %0d descriptors above Aprev and not held, %0d dropped", halved_over,
            halved_drops));
      check(doubled_held > 0, "X never held in the doubled window");
    endtask
  endclass

  // LFSR_SEED fields, then seed loads under traffic. Class 1 runs at AR = 2048000, so Acur = Aprev
  // = 256,000. A new flow sends 509,300 bytes in one window and 300 bytes in every cycle from w-8
  // to w+8 of the next, where a seed write completes in w. The descriptor of w takes u from the
  // seed, so it is dropped on R with u = 0 and admitted with u = 65535.
  class test_lfsr_seed_register extends lfsr_test;
    localparam bit [23:0] FIXED_AR = 24'd2048000;
    localparam longint unsigned WINDOW = 16384;

    function new();
      super.new("lfsr_seed_register");
    endfunction

    virtual function longint unsigned budget();
      return 160_000;
    endfunction

    task load_and_check(lfsr_stim_at stim, bit [30:0] seed, bit exp_admit);
      bit              [63:0] flow;
      longint unsigned        b;
      longint unsigned        w;
      int                     from;
      int                     loaded;
      bit                     err;

      flow = env.rng.next64();
      b = env.next_boundary();
      if (b + 1000 < env.tcycle + WINDOW + 100) b += WINDOW;
      for (int i = 0; i < 50; i++) stim.add(b + 1 - WINDOW + 1000 + 20 * i, flow, 3'd1, 14'd10186);
      w = b + 1000;
      for (longint unsigned t = w - 8; t <= w + 8; t++) stim.add(t, flow, 3'd1, 14'd300);

      while (env.tcycle + 10 < w) tick();
      write_at(w, TB_LFSR_SEED, {1'b0, seed}, err);
      check(!err, $sformatf("LFSR_SEED write of 0x%08h refused", seed));
      read_expect(TB_LFSR_SEED, {1'b0, seed});
      wait_cycles(40);

      // every verdict of the flow from the rule with its own sample
      from = 0;
      loaded = 0;
      foreach (stim.results[k]) if (stim.results[k].sig == flow) begin
        lfsr_result_t    r;
        longint unsigned t;
        bit              exp;
        r = stim.results[k];
        t = r.pred.accept_cycle;
        exp = rule_admit(r.pred, 17'h10000 - 17'(r.pred.u));
        from++;
        check(r.pred.acur == 28'd256000 && r.admit == exp, $sformatf(
              "descriptor in %0d (load in %0d): acur %0d admit %0b, expected admit %0b", t, w,
              r.pred.acur, r.admit, exp));
        if (t == w) begin
          loaded++;
          check(r.pred.r == 28'd509300 && r.pred.u == seed[15:0] && r.admit == exp_admit,
                $sformatf("descriptor in the load cycle: r %0d u %0d admit %0b, expected u %0d admit %0b",
                          r.pred.r, r.pred.u, r.admit, seed[15:0], exp_admit));
        end
      end
      check(from == 67 && loaded == 1, $sformatf(
            "%0d verdicts of the flow around the load in %0d, %0d in the load cycle", from, w,
            loaded));
    endtask

    virtual task body();
      lfsr_stim_at stim;
      stim = new(env);
      set_stim(stim);

      // LFSR_SEED refuses zero in bits 30 to 0 and reads bit 31 as zero
      wait_t0();
      write_expect(TB_LFSR_SEED, 32'h8000_0000, 1);
      write_expect(TB_LFSR_SEED, 32'h0000_0000, 1);
      read_expect(TB_LFSR_SEED, 32'h0000_ace1);
      write_expect(TB_LFSR_SEED, 32'hffff_ffff);
      read_expect(TB_LFSR_SEED, 32'h7fff_ffff);
      write_expect(TB_LFSR_SEED, 32'h8000_ace1);
      read_expect(TB_LFSR_SEED, 32'h0000_ace1);

      fix_share(1, FIXED_AR);
      wait_cycles(TB_LATENCY + 2);

      load_and_check(stim, 31'h0001_0000, 0);
      load_and_check(stim, 31'h7fff_ffff, 1);
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    test_lfsr_rotation    t_rotation;
    test_lfsr_zero_sample t_zero;
    test_lfsr_drop_pairs  t_pairs;
    test_held_flag_rise   t_held;
    test_lfsr_seed_register t_seed;
    case (name)
      "lfsr_rotation": begin
        t_rotation = new();
        return t_rotation;
      end
      "lfsr_zero_sample": begin
        t_zero = new();
        return t_zero;
      end
      "lfsr_drop_pairs": begin
        t_pairs = new();
        return t_pairs;
      end
      "held_flag_rise": begin
        t_held = new();
        return t_held;
      end
      "lfsr_seed_register": begin
        t_seed = new();
        return t_seed;
      end
      default: return null;
    endcase
  endfunction
endpackage
