/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package brc_afd_tests_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;

  // descriptors scheduled by window index, each flow sent reps times at the start of its window
  class stim_schedule extends brc_afd_stim;
    brc_afd_env             env;
    bit              [63:0] plan_sig[int]    [$];
    bit              [ 2:0] plan_cls[int]    [$];
    int unsigned            reps                  = 4;
    afd_desc_t              pending      [$];
    longint unsigned        loaded                = '1;
    brc_afd_rng             rng;

    function new(brc_afd_env test_env, longint unsigned seed);
      env = test_env;
      rng = new(seed);
    endfunction

    function void add(int window, bit [63:0] sig, bit [2:0] cls);
      plan_sig[window].push_back(sig);
      plan_cls[window].push_back(cls);
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      longint unsigned window;
      sig = '0;
      cls = '0;
      len = '0;
      window = 64'(env.boundaries.size());
      if (window != loaded) begin
        loaded = window;
        if (plan_sig.exists(int'(window))) begin
          for (int r = 0; r < int'(reps); r++) begin
            foreach (plan_sig[int'(window)][i]) begin
              afd_desc_t d;
              d.sig = plan_sig[int'(window)][i];
              d.cls = plan_cls[int'(window)][i];
              d.len = 14'(rng.range(64, 1500));
              pending.push_back(d);
            end
          end
        end
      end
      if (pending.size() == 0 || env.in_reset || cycle == 0) return 0;
      sig = pending[0].sig;
      cls = pending[0].cls;
      len = pending[0].len;
      void'(pending.pop_front());
      return 1;
    endfunction
  endclass

  // admitted and offered bytes of one flow per window
  class stim_alternate extends brc_afd_stim;
    brc_afd_env             env;
    bit              [63:0] flow_sig;
    bit              [ 2:0] flow_cls;
    int unsigned            first_window;
    longint unsigned        offered[int];
    longint unsigned        admitted[int];
    int                     offer_window  [$];

    function new(brc_afd_env test_env, bit [63:0] sig, bit [2:0] cls, int unsigned first);
      env = test_env;
      flow_sig = sig;
      flow_cls = cls;
      first_window = first;
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      int window;
      sig = flow_sig;
      cls = flow_cls;
      len = 14'd1500;
      window = int'(env.boundaries.size());
      if (env.in_reset || cycle == 0 || window < int'(first_window) || ((window - int'(first_window)) % 2) != 0)
        return 0;
      offer_window.push_back(window);
      return 1;
    endfunction

    virtual function void on_verdict(longint unsigned cycle, bit [63:0] sig, bit [2:0] cls,
                                     bit [13:0] len, bit admit, bit shared, bit [13:0] flow);
      int window;
      window = offer_window.pop_front();
      offered[window] += 64'(len);
      if (admit) admitted[window] += 64'(len);
    endfunction
  endclass

  class test_smoke extends brc_afd_test;
    function new();
      super.new("smoke");
    endfunction

    virtual function longint unsigned budget();
      return 20_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool pool;
      pool = random_pool(200);
      wait_t0();
      read_expect(TB_ID, TB_ID_VALUE);
      wait_until(TB_INIT_VISITS + 3000);
      expect_no_forced("smoke");
    endtask
  endclass

  // random mix over many sets at full load, across the first window rollover
  class test_rand_mix extends brc_afd_test;
    function new();
      super.new("rand_mix");
    endfunction

    virtual function longint unsigned budget();
      return 90_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] data;
      pool = random_pool(3000);
      pool.fresh_percent = 10;
      pool.len_min = 0;
      pool.len_big_percent = 3;
      env.offer_withdraw = 5;
      env.offer_change = 10;
      start();
      while (env.tcycle < 68_000) begin
        wait_cycles(997);
        write_expect(TB_SNAP_CTRL, env.rng.below(8));
        for (int i = 0; i < 8; i++) read_reg(TB_SNAP_BASE + 12'(4 * i), data);
        read_reg(TB_STATUS, data);
        read_reg(TB_AR_STATUS + 12'(4 * env.rng.below(8)), data);
      end
      check(env.boundaries.size() >= 1, "no window rollover reached");
      expect_no_forced("rand_mix");
    endtask
  endclass

  // random mix with a random and bursty verdict sink
  class test_rand_mix_bp extends brc_afd_test;
    function new();
      super.new("rand_mix_bp");
    endfunction

    virtual function longint unsigned budget();
      return 60_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool pool;
      pool = random_pool(1500);
      pool.fresh_percent = 5;
      pool.load = 90;
      env.offer_withdraw = 10;
      env.offer_change = 20;
      start();
      env.sink.set_random(60);
      wait_cycles(15_000);
      env.sink.set_burst(1, 50, 1, 40);
      wait_cycles(15_000);
      env.sink.set_random(97);
      pool.load = 100;
      wait_cycles(10_000);
      check(env.n_credit_stall > 0, "credits never ran out");
    endtask
  endclass

  // one flow in every cycle, across a rollover with a commit and a plain rollover
  class test_same_flow_rollover extends brc_afd_test;
    function new();
      super.new("same_flow_rollover");
    endfunction

    virtual function longint unsigned budget();
      return 90_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool pool;
      pool = new(seed);
      pool.add_flow(64'h0123_4567_89ab_cdef, 3'd2);
      pool.len_min = 0;
      pool.len_max = 1500;
      set_stim(pool);
      start(14);
      wait_window(2);
      wait_cycles(1000);
      check(window_index() == 2 && env.win_k == 14, "window mirror out of step");
      expect_no_forced("same_flow_rollover");
    endtask
  endclass

  // flows of one set on alternate cycles, then five flows of one set in turn
  class test_alt_flows_set extends brc_afd_test;
    function new();
      super.new("alt_flows_set");
    endfunction

    virtual function longint unsigned budget();
      return 30_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] sigs [$];
      bit               [11:0] set;
      pool = new(seed);
      pool.order = POOL_ROUND_ROBIN;
      pool.len_min = 40;
      pool.len_max = 9000;
      set = 12'(env.rng.below(4096));
      sigs_in_set(TB_KEY_RESET, set, 2, sigs);
      pool.add_flow(sigs[0], 3'd1);
      pool.add_flow(sigs[1], 3'd1);
      set_stim(pool);
      start();
      wait_cycles(4000);

      // same tags in another class are different flows
      pool.add_flow(sigs[0], 3'd6);
      pool.add_flow(sigs[1], 3'd6);
      wait_cycles(4000);

      // five keys in a set of four ways: the last ones fall back to the shared entries
      pool.sigs.delete();
      pool.classes.delete();
      pool.position = 0;
      sigs.delete();
      sigs_in_set(TB_KEY_RESET, set + 12'd1, 5, sigs);
      for (int i = 0; i < 5; i++) pool.add_flow(sigs[i], 3'd4);
      wait_cycles(6000);
      check(env.n_shared > 0, "no verdict charged to a shared entry");
      expect_no_forced("alt_flows_set");
    endtask
  endclass

  // new flows hit in the very next cycle; deletes of flows still in the pipeline
  class test_insert_hit extends brc_afd_test;
    function new();
      super.new("insert_hit");
    endfunction

    virtual function longint unsigned budget();
      return 40_000;
    endfunction

    virtual task body();
      brc_afd_stim_list        list;
      bit               [63:0] sigs   [$];
      bit               [ 2:0] classes[$];
      bit               [11:0] sets   [8];
      bit               [31:0] status;
      list = new();
      foreach (sets[i]) sets[i] = 12'(env.rng.below(4096));
      for (int i = 0; i < 8; i++) sigs_in_set(TB_KEY_RESET, sets[i], 6, sigs);
      foreach (sigs[i]) classes.push_back(3'(env.rng.below(2)));
      set_stim(list);
      start();

      for (int round = 0; round < 6; round++) begin
        for (int n = 0; n < 400; n++) begin
          int unsigned a;
          int unsigned b;
          a = env.rng.below(sigs.size());
          b = env.rng.below(sigs.size());
          list.add(sigs[a], classes[a], 14'(env.rng.range(0, 2000)));
          list.add(sigs[a], classes[a], 14'(env.rng.range(0, 2000)));
          list.add(sigs[b], classes[b], 14'(env.rng.range(0, 2000)), env.rng.chance(20) ? 1 : 0);
        end
        // a delete lands among descriptors of the same flow
        for (int d = 0; d < 4; d++) begin
          int unsigned v;
          v = env.rng.below(sigs.size());
          for (int k = 0; k < 20; k++) list.add(sigs[v], classes[v], 14'd100, (k % 3 == 0) ? 1 : 0);
          command(TB_OP_DELETE, sigs[v], classes[v], 0, 0, 0, status);
        end
        while (!list.empty()) tick();
      end
    endtask
  endclass

  // full sets fall back to the shared entry of the class
  class test_full_set_shared extends brc_afd_test;
    function new();
      super.new("full_set_shared");
    endfunction

    virtual function longint unsigned budget();
      return 30_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] sigs [$];
      pool = new(seed);
      pool.order = POOL_ROUND_ROBIN;
      for (int s = 0; s < 6; s++) begin
        sigs.delete();
        sigs_in_set(TB_KEY_RESET, 12'(env.rng.below(4096)), 8, sigs);
        for (int i = 0; i < 6; i++) pool.add_flow(sigs[i], 3'(s));
        pool.add_flow(sigs[6], 3'(s + 1));
        pool.add_flow(sigs[7], 3'(s + 2));
      end
      set_stim(pool);
      start();
      wait_cycles(15_000);
      check(env.n_shared > 0, "no verdict charged to a shared entry");
      expect_no_forced("full_set_shared");
    endtask
  endclass

  // commit requests completing in a boundary cycle and one cycle after one
  class test_commit_rollover extends brc_afd_test;
    function new();
      super.new("commit_rollover");
    endfunction

    virtual function longint unsigned budget();
      return 140_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit                      err;
      longint unsigned         b;
      bit               [31:0] data;
      pool = random_pool(2000);
      pool.len_big_percent = 2;
      start();
      set_window(14);
      write_expect(prof_reg(0, 0), 32'h0000_00c0);

      // request in the boundary cycle: carried out there
      b = env.next_boundary();
      write_at(b, TB_COMMIT, 1, err);
      check(!err && env.gen == 1 && env.win_k == 14,
            "commit in the boundary cycle not carried out");
      wait_until(b + 14);
      read_expect(TB_STATUS, 32'h0000_0100, 32'h0000_ff02);

      // request one cycle after a boundary: waits a whole window
      wait_window(2);
      write_expect(prof_reg(0, 0), 32'h0000_0200);
      write_expect(TB_TUPD_CFG, 32'd512);
      b = env.next_boundary();
      write_at(b + 1, TB_COMMIT, 1, err);
      check(!err, "commit request refused");
      read_expect(TB_STATUS, 32'h0000_0102, 32'h0000_ff02);
      wait_window(4);
      check(env.gen == 2, "commit one cycle after a boundary not carried out at the next one");

      // request in a boundary cycle that is also an update cycle
      wait_cycles(20);
      write_expect(cls_reg(1, TB_CLS_ARMAX), 32'h40_0000);
      write_expect(prof_reg(0, 0), 32'h0000_0100);
      b = env.next_boundary();
      write_at(b, TB_COMMIT, 1, err);
      check(!err && env.gen == 3, "third commit not carried out");
      wait_cycles(40);
      read_reg(TB_AR_STATUS + 12'h4, data);
      check(data <= 32'h40_0000, "AR of class 1 above the committed limit");
      wait_cycles(2000);
    endtask
  endclass

  // commits changing the window length up and down, weights, floors and profiles under traffic
  class test_commit_tw_weights extends brc_afd_test;
    function new();
      super.new("commit_tw_weights");
    endfunction

    virtual function longint unsigned budget();
      return 170_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] status;
      pool = random_pool(800, 8'h0f);
      pool.len_min = 200;
      pool.len_max = 1500;
      pool.enabled = 0;
      start(14);

      // a few flows with their own profiles
      for (int i = 0; i < 12; i++)
        command(TB_OP_INSTALL, pool.sigs[i], pool.classes[i], 4'(1 + i % 4), 0, 0, status);
      pool.enabled = 1;

      wait_window(1);
      wait_cycles(20);
      set_window(15);
      write_expect(prof_reg(1, 0), 32'h0080);
      write_expect(prof_reg(2, 0), 32'h0300);
      write_expect(prof_reg(3, 1), 32'h00_4000);
      write_expect(cls_reg(2, TB_CLS_CTRL), 32'h0023_0644);
      commit_now();
      check(env.win_k == 15, "window not 2^15 after commit");

      wait_cycles(4000);
      set_window(14);
      write_expect(prof_reg(4, 0), 32'h0040);
      write_expect(prof_reg(1, 0), 32'h0200);
      write_expect(cls_reg(0, TB_CLS_CTRL), 32'h0010_0644);
      commit_now();
      check(env.win_k == 14, "window not 2^14 after commit");

      wait_cycles(3000);
      write_expect(prof_reg(2, 1), 32'h00_0800);
      write_expect(cls_reg(3, TB_CLS_CTRL), 32'h0041_0533);
      commit_now();
      wait_window(window_index() + 1);
      wait_cycles(500);
    endtask
  endclass

  // verdict backpressure bursts until the credits run out
  class test_backpressure extends brc_afd_test;
    function new();
      super.new("backpressure");
    endfunction

    virtual function longint unsigned budget();
      return 45_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool pool;
      pool = random_pool(500);
      env.offer_withdraw = 10;
      env.offer_change = 20;
      start();
      env.sink.set_burst(1, 40, 1, 60);
      wait_cycles(12_000);
      env.sink.set_random(30);
      wait_cycles(8000);
      env.sink.mode = RDY_NEVER;
      wait_cycles(300);
      check(longint'(env.acc_q.size()) == TB_CREDITS,
            "outstanding verdicts not at the credit limit");
      env.sink.mode = RDY_ALWAYS;
      wait_cycles(200);
      env.sink.set_burst(1, 3, 1, 3);
      wait_cycles(5000);
      check(env.n_credit_stall > 0, "credits never ran out");
    endtask
  endclass

  // resets under traffic, with a descriptor and an access in the first cycle after reset and after the sweep
  class test_reset_traffic extends brc_afd_test;
    function new();
      super.new("reset_traffic");
    endfunction

    virtual function longint unsigned budget();
      return 60_000;
    endfunction

    task first_cycles(bit [11:0] addr, bit [31:0] data, bit write, longint unsigned sweep_read);
      int                      id;
      bit                      err;
      bit               [31:0] rdata;
      brc_afd_stim_pool        pool;

      // offered and requested while still in reset, so both meet T0
      pool = new(env.rng.next64());
      pool.add_random_flows(300);
      set_stim(pool);
      id = env.apb_post(write, addr, data);
      wait_t0();
      apb_wait(id, err, rdata);
      check(env.apb_rsp[id].complete_cycle == 1, "access pending at T0 not completed in T0+1");
      wait_until(sweep_read - 3);
      apb_wait(env.apb_post(0, TB_STATUS, 0, 4'hf, longint'(sweep_read) - 1), err, rdata);
      check(rdata[0] == (sweep_read < TB_INIT_VISITS),
            "STATUS.INIT_BUSY wrong at the end of the sweep");
      check(env.first_accept == TB_INIT_VISITS, $sformatf(
            "first descriptor after reset accepted in %0d, expected %0d",
            env.first_accept,
            TB_INIT_VISITS
            ));
    endtask

    virtual task body();
      longint unsigned accepted;

      // offers are changed but never withdrawn, so that one stands in the first cycle after a sweep
      env.offer_change = 20;
      first_cycles(TB_ID, 0, 0, TB_INIT_VISITS - 1);
      check(env.n_accepted >= 1, "nothing accepted after the first sweep");

      // reset in mid-traffic with verdicts in flight and an access pending
      env.sink.set_random(70);
      wait_cycles(3000);
      reset_pulse(3);
      env.sink.mode = RDY_ALWAYS;
      accepted = env.n_accepted;
      first_cycles(TB_LFSR_SEED, 32'h0000_5a5a, 1, TB_INIT_VISITS);
      check(env.n_accepted > accepted, "nothing accepted after the second sweep");
      read_expect(TB_LFSR_SEED, 32'h5a5a);

      // reset during the init sweep, then a one-cycle pulse
      wait_cycles(1500);
      reset_pulse(1);
      wait_t0();
      read_expect(TB_LFSR_SEED, 32'hace1);
      wait_until(2000);
      reset_pulse(2);
      first_cycles(TB_HASH_KEY_LO, 0, 0, TB_INIT_VISITS);
      wait_cycles(3000);
      env.sink.set_random(50);
      wait_cycles(1000);
      reset_pulse(1);
      wait_t0();
      wait_init_done();
      wait_cycles(2000);
      check(env.resets >= 4, "fewer resets than planned");
    endtask
  endclass

  // every table command, with failures, eviction and an all-pinned set
  class test_table_cmds extends brc_afd_test;
    function new();
      super.new("table_cmds");
    endfunction

    virtual function longint unsigned budget();
      return 40_000;
    endfunction

    task expect_status(bit [31:0] status, bit fail_bit, bit [13:0] flow, string what);
      check(status[1] && !status[0], $sformatf("%s: command not done (status 0x%08h)", what, status
            ));
      check(status[2] == fail_bit, $sformatf("%s: FAIL %0b, expected %0b", what, status[2], fail_bit
            ));
      check(status[29:16] == flow, $sformatf(
            "%s: FLOW 0x%04h, expected 0x%04h", what, status[29:16], flow));
    endtask

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] sigs   [$];
      bit               [31:0] status;
      bit               [11:0] set;
      bit                      err;
      int                      id;
      pool = new(seed);
      set  = 12'(env.rng.below(4096));
      sigs_in_set(TB_KEY_RESET, set, 8, sigs);
      pool.len_min = 64;
      pool.len_max = 600;
      pool.load = 40;
      set_stim(pool);
      start();

      command_full(TB_OP_LOOKUP, sigs[0], 3'd2, 0, 0, 0, status);
      expect_status(status, 1, 0, "look up of an absent flow");
      command_full(TB_OP_INSTALL, sigs[0], 3'd2, 4'd3, 0, 0, status);
      expect_status(status, 0, {2'd0, set}, "install into an empty set");
      command_full(TB_OP_LOOKUP, sigs[0], 3'd2, 0, 0, 0, status);
      expect_status(status, 0, {2'd0, set}, "look up");
      check(status[3], "look up without HIT");
      command_full(TB_OP_LOOKUP, sigs[0], 3'd3, 0, 0, 0, status);
      expect_status(status, 1, 0, "look up in another class");

      // traffic of the installed flows and of others in the set
      pool.add_flow(sigs[0], 3'd2);
      pool.add_flow(sigs[4], 3'd2);
      pool.add_flow(sigs[5], 3'd2);
      pool.add_random_flows(100);
      wait_cycles(500);

      command_full(TB_OP_SETPROF, sigs[0], 3'd2, 4'd5, 0, 0, status);
      expect_status(status, 0, {2'd0, set}, "set profile");
      command_full(TB_OP_SETPROF, sigs[7], 3'd2, 4'd5, 0, 0, status);
      expect_status(status, 1, 0, "set profile of an absent flow");

      // fill the set, then evict the lowest unpinned way
      pool.load = 0;
      wait_cycles(100);
      for (int i = 1; i < 4; i++) begin
        command_full(TB_OP_INSTALL, sigs[i], 3'd2, 4'(i), 0, 0, status);
        check(!status[2], "install into a set with a free way failed");
      end
      for (int w = 0; w < 4; w++) begin
        command_full(TB_OP_READ, 0, 0, 0, 0, {2'(w), set}, status);
        expect_status(status, 0, {2'(w), set}, "read");
      end
      command_full(TB_OP_INSTALL, sigs[6], 3'd2, 4'd6, 0, 0, status);
      command_full(TB_OP_READ, 0, 0, 0, 0, {2'd0, set}, status);
      pool.load = 60;
      wait_cycles(300);

      // pin what is in the set, then an install finds all four pinned
      for (int i = 0; i < 8; i++) command_full(TB_OP_INSTALL, sigs[i], 3'd2, 4'd1, 1, 0, status);
      command_full(TB_OP_INSTALL, sigs[4], 3'd2, 0, 1, 0, status);
      expect_status(status, 1, 0, "install into a set of four pinned ways");
      command_full(TB_OP_INSTALL, sigs[7], 3'd5, 0, 0, 0, status);
      expect_status(status, 1, 0, "install of another class into a set of four pinned ways");
      wait_cycles(200);

      // unpin, unpin of an unpinned flow, of an absent one
      for (int i = 0; i < 8; i++) command_full(TB_OP_UNPIN, sigs[i], 3'd2, 0, 0, 0, status);
      for (int i = 0; i < 8; i++) command_full(TB_OP_UNPIN, sigs[i], 3'd2, 0, 0, 0, status);
      wait_cycles(200);

      // delete twice
      for (int i = 0; i < 8; i++) command_full(TB_OP_DELETE, sigs[i], 3'd2, 0, 0, 0, status);
      for (int i = 0; i < 8; i++) command_full(TB_OP_DELETE, sigs[i], 3'd2, 0, 0, 0, status);
      command_full(TB_OP_READ, 0, 0, 0, 0, 14'(env.rng.below(16384)), status);
      check(!status[2], "read failed");

      // a command while one is busy, and illegal operations
      write_expect(TB_CMD_CTRL, {29'b0, TB_OP_LOOKUP});
      id = env.apb_post(1, TB_CMD_CTRL, {29'b0, TB_OP_LOOKUP});
      apb_wait(id, err, status);
      check(err, "CMD_CTRL write while busy accepted");
      write_expect(TB_CMD_CTRL, 0, 1);
      write_expect(TB_CMD_CTRL, 7, 1);
      wait_command(status);
      wait_cycles(500);
    endtask
  endclass

  // flush under traffic, a descriptor right after the marker, pin, two flushes and unpin
  class test_flush_traffic extends brc_afd_test;
    function new();
      super.new("flush_traffic");
    endfunction

    virtual function longint unsigned budget();
      return 120_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] sigs   [$];
      bit               [31:0] status;
      bit               [11:0] set;
      longint unsigned         w;
      bit                      err;
      pool = new(seed);
      set  = 12'(env.rng.below(4096));
      sigs_in_set(TB_KEY_RESET, set, 6, sigs);
      for (int i = 0; i < 6; i++) pool.add_flow(sigs[i], (i < 3) ? 3'd2 : 3'd4);
      pool.add_random_flows(300, 8'h3c);
      pool.load = 50;
      set_stim(pool);
      start();
      command(TB_OP_INSTALL, sigs[0], 3'd2, 4'd2, 1, 0, status);
      wait_cycles(2000);

      // under full load the marker takes a forced slot, and the next descriptor sees the new mark
      pool.load = 100;
      wait_cycles(100);
      write_expect(TB_FLUSH, 2);
      w = env.tcycle;
      write_expect(TB_FLUSH, 4, 1);
      wait_cycles(TB_SLOT_WAIT + 4);
      check(forced_in(w, w + TB_SLOT_WAIT) == 1, "flush marker not started within 32 cycles");
      wait_cycles(200);
      pool.load = 50;
      wait_flush_done();
      wait_cycles(1000);

      // pinned flow across two flushes, then unpinned
      command(TB_OP_INSTALL, sigs[3], 3'd4, 4'd3, 1, 0, status);
      wait_cycles(500);
      write_expect(TB_FLUSH, 4);
      wait_flush_done();
      wait_cycles(300);
      apb_write(TB_FLUSH, 4, err);
      check(!err, "second flush refused after the first finished");
      wait_cycles(50);
      command_full(TB_OP_LOOKUP, sigs[3], 3'd4, 0, 0, 0, status);
      wait_flush_done();
      command_full(TB_OP_UNPIN, sigs[3], 3'd4, 0, 0, 0, status);
      command_full(TB_OP_UNPIN, sigs[0], 3'd2, 0, 0, 0, status);
      wait_cycles(2000);

      // without traffic of its own the unpinned flow is gone after a flush
      pool.enabled = 0;
      wait_cycles(100);
      write_expect(TB_FLUSH, 4);
      wait_flush_done();
      command_full(TB_OP_LOOKUP, sigs[3], 3'd4, 0, 0, 0, status);
      check(status[2], "unpinned flow survived a flush of its class");
      wait_cycles(1000);
    endtask
  endclass

  // flows returning after AGE_LIMIT-1, AGE_LIMIT and more windows, with the scrub fast or slow
  class test_aging extends brc_afd_test;
    bit fast;

    function new(string name, bit fast_scrub);
      super.new(name);
      fast = fast_scrub;
    endfunction

    virtual function longint unsigned budget();
      return 400_000;
    endfunction

    virtual task body();
      stim_schedule        plan;
      bit           [63:0] sigs   [$];
      bit           [31:0] status;
      int                  groups [7] [2];
      plan = new(env, seed);
      plan.reps = 3;
      set_stim(plan);

      // first window and return window of each group
      groups = '{'{1, 3}, '{1, 4}, '{1, 6}, '{2, 13}, '{13, 18}, '{13, 16}, '{14, 17}};
      for (int g = 0; g < 7; g++) begin
        sigs.delete();
        sigs_in_set(TB_KEY_RESET, 12'(100 + (g % 3)), 3, sigs);
        for (int i = 0; i < 3; i++) begin
          plan.add(groups[g][0], sigs[i], 3'(g));
          plan.add(groups[g][1], sigs[i], 3'(g));
          plan.add(groups[g][1] + 1, sigs[i], 3'(g));
        end
      end
      sigs.delete();
      sigs_in_set(TB_KEY_RESET, 12'd200, 4, sigs);
      plan.add(1, sigs[0], 3'd7);
      plan.add(1, sigs[1], 3'd7);
      plan.add(1, sigs[2], 3'd7);
      plan.add(5, sigs[1], 3'd7);
      plan.add(18, sigs[0], 3'd7);
      plan.add(18, sigs[1], 3'd7);
      plan.add(18, sigs[2], 3'd7);

      // a small fixed share, so that counts and profiles show in the verdicts
      wait_t0();
      write_expect(TB_AGE_LIMIT, 3);
      if (fast) write_expect(TB_SCRUB_CFG, 4);
      start(14, 0, 24'h00_2000);
      wait_until(TB_INIT_VISITS + TB_INIT_DELAY + 100);

      // a pinned flow and a flow with its own profile before it goes stale
      wait_window(1);
      wait_cycles(200);
      command(TB_OP_INSTALL, sigs[0], 3'd7, 4'd3, 1, 0, status);
      command(TB_OP_SETPROF, sigs[2], 3'd7, 4'd5, 0, 0, status);
      write_expect(prof_reg(5, 0), 32'h0010);
      write_expect(prof_reg(3, 0), 32'h0020);
      write_expect(TB_COMMIT, 1);
      wait_window(19);
      wait_cycles(300);
      command_full(TB_OP_LOOKUP, sigs[0], 3'd7, 0, 0, 0, status);
      check(!status[2], "pinned flow lost");
    endtask
  endclass

  // shared entries and pinned flows idle across the epoch wrap
  class test_epoch_wrap extends brc_afd_test;
    function new();
      super.new("epoch_wrap");
    endfunction

    virtual function longint unsigned budget();
      return 1_300_000;
    endfunction

    virtual task body();
      stim_schedule plan;
      bit [63:0]    s3[$];
      bit [63:0]    s5[$];
      bit [31:0]    status;
      int unsigned  horizon;
      horizon = 1 << TB_EPOCH_W;
      if (TB_EPOCH_W > 8) begin
        fail("epoch_wrap needs a build with a short epoch");
        return;
      end
      plan = new(env, seed);
      plan.reps = 20;
      set_stim(plan);
      sigs_in_set(TB_KEY_RESET, 12'd300, 6, s3);
      sigs_in_set(TB_KEY_RESET, 12'd301, 6, s5);
      start(14, 0, 24'h01_0000);

      // four pinned flows fill each set, so the next keys go to the shared entries
      for (int i = 0; i < 4; i++) begin
        command(TB_OP_INSTALL, s3[i], 3'd3, 0, 1, 0, status);
        command(TB_OP_INSTALL, s5[i], 3'd5, 0, 1, 0, status);
      end
      plan.add(1, s3[4], 3'd3);
      plan.add(1, s3[0], 3'd3);
      plan.add(2, s3[4], 3'd3);
      plan.add(2, s5[4], 3'd5);
      plan.add(2, s5[1], 3'd5);
      plan.add(int'(horizon) + 1, s3[4], 3'd3);
      plan.add(int'(horizon) + 1, s3[5], 3'd3);
      plan.add(int'(horizon) + 1, s3[0], 3'd3);
      plan.add(int'(horizon) + 3, s5[4], 3'd5);
      plan.add(int'(horizon) + 3, s5[1], 3'd5);
      plan.add(int'(horizon) + 4, s5[4], 3'd5);
      // pinned records read back before and after the wrap
      wait_window(3);
      command_full(TB_OP_LOOKUP, s3[0], 3'd3, 0, 0, 0, status);
      command_full(TB_OP_LOOKUP, s5[1], 3'd5, 0, 0, 0, status);
      wait_window(64'(horizon) + 2);
      command_full(TB_OP_LOOKUP, s3[0], 3'd3, 0, 0, 0, status);
      command_full(TB_OP_LOOKUP, s5[1], 3'd5, 0, 0, 0, status);
      wait_window(64'(horizon) + 5);
      wait_cycles(500);
      command_full(TB_OP_LOOKUP, s5[1], 3'd5, 0, 0, 0, status);
      check(env.n_shared > 0 && env.n_drop > 0, "no shared verdicts or no drops");
    endtask
  endclass

  // AR falls to ARMIN under a saturated queue; once the queue empties it climbs back to ARMAX in
  // classes 0 to 3, each with a held flow, and in the idle classes 4 to 7 after their seen flags clear
  class test_ar_recover extends brc_afd_test;
    function new();
      super.new("ar_recover");
    endfunction

    virtual function longint unsigned budget();
      return 115_000;
    endfunction

    task expect_ar(bit [7:0] at_max, string when);
      bit [31:0] ar;
      bit [31:0] exp;
      for (int c = 0; c < 8; c++) begin
        exp = at_max[c] ? 32'(TB_ARMAX_RESET) : 32'(TB_ARMIN_RESET);
        read_reg(TB_AR_STATUS + 12'(4 * c), ar);
        check(ar == exp, $sformatf("AR of class %0d 0x%06h %s, expected 0x%06h", c, ar, when, exp));
      end
    endtask

    virtual task body();
      brc_afd_stim_pool pool;
      brc_afd_stim_pool held;
      longint unsigned  last_seen;
      pool = random_pool(400);
      pool.load = 30;
      start(14, 16);
      wait_window(1);
      force_depths(24'hff_ffff);
      wait_cycles(6000);
      expect_ar(8'h00, "under a saturated queue");

      // every descriptor of these flows exceeds the elapsed allotment even at ARMAX, so each of
      // classes 0 to 3 has a held descriptor in every update period, and classes 4 to 7 go idle
      held = new(seed + 1);
      for (int c = 0; c < 4; c++) held.add_flow(held.rng.next64(), 3'(c));
      held.order = POOL_ROUND_ROBIN;
      held.len_min = 9000;
      held.len_max = 16383;
      set_stim(held);
      foreach (env.q_force[c]) env.q_force_value[c] = 0;
      wait_cycles(20);
      last_seen = window_index();
      wait_cycles(8980);
      expect_ar(8'h0f, "after the queue emptied");

      // the seen flags of classes 4 to 7 clear at the second boundary after their last descriptor
      wait_window(last_seen + 1);
      wait_until(env.next_boundary() - 200);
      expect_ar(8'h0f, "in the window after the last descriptor of classes 4 to 7");
      wait_window(last_seen + 2);
      wait_cycles(4000);
      expect_ar(8'hff, "a window after the last descriptor of classes 4 to 7");
      foreach (env.q_force[c]) env.q_force[c] = 0;
      wait_cycles(1000);
    endtask
  endclass

  // AGE_LIMIT and hash key writes run the init sweep; a command waiting for it goes first
  class test_age_limit_init extends brc_afd_test;
    function new();
      super.new("age_limit_init");
    endfunction

    virtual function longint unsigned budget();
      return 45_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] status;
      longint unsigned         w;
      longint unsigned         forced;
      pool = random_pool(600);
      start();
      wait_cycles(2000);

      // out of range: no sweep
      write_expect(TB_AGE_LIMIT, 1, 1);
      write_expect(TB_AGE_LIMIT, TB_AGE_MAX + 1, 1);
      write_expect(TB_AGE_LIMIT, 7, 1, 4'b0001);
      wait_cycles(100);
      expect_no_forced("before the sweep");

      // sweep under full load
      write_expect(TB_AGE_LIMIT, 5);
      w = env.tcycle;
      wait_cycles(200);
      read_expect(TB_STATUS, 1, 1);
      read_expect(TB_AGE_LIMIT, 5);
      wait_until(w + TB_INIT_DELAY + TB_INIT_VISITS + 100);
      read_expect(TB_STATUS, 0, 1);
      expect_no_forced("after the sweep");

      // a second write restarts the sweep, and a command written during it waits for its end
      write_expect(TB_HASH_KEY_LO, 32'h0bad_cafe);
      wait_cycles(300);
      write_expect(TB_HASH_KEY_HI, 32'h1357_9bdf);
      w = env.tcycle;
      command_args(pool.sigs[0], pool.classes[0]);
      write_expect(TB_CMD_CTRL, {29'b0, TB_OP_INSTALL});
      forced = env.n_forced;
      wait_until(w + TB_INIT_DELAY + TB_INIT_VISITS + 100);
      check(
          env.n_forced == forced + 1 && env.forced_cycles[$] == w + TB_INIT_DELAY + TB_INIT_VISITS,
          "command waiting for the sweep not started straight after it");
      wait_command(status);
      check(!status[2], "install after the sweep failed");
      wait_cycles(3000);
    endtask
  endclass

  // commit lowering ARMAX and raising ARMIN clamps every AR at once
  class test_ar_limits_commit extends brc_afd_test;
    function new();
      super.new("ar_limits_commit");
    endfunction

    virtual function longint unsigned budget();
      return 110_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] ar;
      pool = random_pool(600);
      pool.load = 50;

      // an empty queue from T0 never reaches QMAX, so AR of classes 4 to 7 stays at ARMAX
      for (int c = 4; c < 8; c++) begin
        env.q_force[c] = 1;
        env.q_force_value[c] = 24'h00_0000;
      end
      start(14, 16);
      wait_window(1);
      for (int c = 0; c < 4; c++) begin
        env.q_force[c] = 1;
        env.q_force_value[c] = 24'h80_0000;
      end
      wait_cycles(6000);
      for (int c = 4; c < 8; c++) begin
        read_reg(TB_AR_STATUS + 12'(4 * c), ar);
        check(ar == 32'(TB_ARMAX_RESET), $sformatf(
              "AR of class %0d 0x%06h before the commit, expected ARMAX", c, ar));
      end
      for (int c = 0; c < 4; c++) write_expect(cls_reg(c, TB_CLS_ARMIN), 32'h00_1000);
      for (int c = 4; c < 8; c++) write_expect(cls_reg(c, TB_CLS_ARMAX), 32'h10_0000);
      write_expect(cls_reg(0, TB_CLS_ARMAX), 32'h00_0800);
      commit_now();
      for (int c = 0; c < 8; c++) begin
        bit [31:0] exp;
        exp = (c == 0) ? 32'h800 : (c < 4) ? 32'h1000 : 32'h10_0000;
        read_reg(TB_AR_STATUS + 12'(4 * c), ar);
        check(ar == exp, $sformatf(
              "AR of class %0d 0x%06h after the commit, expected 0x%06h", c, ar, exp));
      end
      wait_cycles(3000);
      for (int c = 4; c < 8; c++) write_expect(cls_reg(c, TB_CLS_ARMAX), 32'h82_3555);
      commit_now();
      wait_cycles(3000);
    endtask
  endclass

  // Ct saturates at 2^28 - 1 in a window of 2^20 cycles
  class test_ct_saturation extends brc_afd_test;
    function new();
      super.new("ct_saturation");
    endfunction

    virtual function longint unsigned budget();
      return 95_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] status;
      bit               [31:0] ct;
      pool = new(seed);
      pool.add_flow(64'hfeed_0000_0000_0042, 3'd5);
      pool.len_min = 16383;
      pool.len_max = 16383;
      pool.enabled = 0;
      set_stim(pool);
      start(20);
      wait_window(1);
      pool.enabled = 1;
      wait_cycles(16_600);
      command(TB_OP_LOOKUP, pool.sigs[0], 3'd5, 0, 0, 0, status);
      read_reg(TB_CMD_RES_CT, ct);
      check(ct == 32'h0fff_ffff, $sformatf("ct 0x%08h, expected saturation", ct));
      wait_cycles(300);
    endtask
  endclass

  // shadow writes polled back-to-back against STATUS around a commit
  class test_shadow_poll extends brc_afd_test;
    function new();
      super.new("shadow_poll");
    endfunction

    virtual function longint unsigned budget();
      return 120_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] status;
      int                      ids    [$];
      longint unsigned         w;
      longint unsigned         b;
      pool = random_pool(40, 8'h01);
      pool.len_min = 1000;
      pool.len_max = 1500;
      pool.enabled = 0;
      start(14);
      foreach (pool.sigs[i])
        command(TB_OP_INSTALL, pool.sigs[i], pool.classes[i], 4'd1, 0, 0, status);
      pool.enabled = 1;
      wait_window(1);
      wait_cycles(20);
      write_expect(prof_reg(1, 0), 32'h0040);
      wait_until(env.next_boundary() - 60);

      // commit request, then a train of shadow writes and STATUS reads through b+20
      write_expect(TB_COMMIT, 1);
      w = env.tcycle;
      b = env.next_boundary();
      for (int i = 0; i < 60; i++) begin
        ids.push_back(env.apb_post(1, prof_reg(1, 0), 32'h0080 + 32'(i)));
        ids.push_back(env.apb_post(0, TB_STATUS, 0));
      end
      foreach (ids[i]) begin
        bit                     err;
        bit              [31:0] data;
        longint unsigned        e;
        apb_wait(ids[i], err, data);
        e = env.apb_rsp[ids[i]].complete_cycle - 1;
        if (i % 2 == 0)
          check(err == (e >= w && e <= b + 13), $sformatf("shadow write in %0d: pslverr %0b", e, err
                ));
        else
          check(data[1] == (e >= w && e <= b + 13), $sformatf(
                "COMMIT_PENDING in %0d: %0b", e, data[1]));
      end
      check(env.apb_rsp[ids[$]].complete_cycle > b + 20, "write train ended before b+20");

      // the last write accepted goes live at the next commit
      commit_now();
      wait_window(window_index() + 1);
    endtask
  endclass

  // every APB error case and every reset value
  class test_apb_errors extends brc_afd_test;
    function new();
      super.new("apb_errors");
    endfunction

    virtual function longint unsigned budget();
      return 30_000;
    endfunction

    task both_error(bit [11:0] addr);
      read_expect(addr, 0, '1, 1);
      write_expect(addr, 32'hffff_ffff, 1);
    endtask

    virtual task body();
      bit [11:0] unmapped[] = '{
          12'h01c,
          12'h028,
          12'h03c,
          12'h064,
          12'h07c,
          12'h0a8,
          12'h0bc,
          12'h0e0,
          12'h0fc,
          12'h108,
          12'h10c,
          12'h1fc,
          12'h214,
          12'h218,
          12'h21c,
          12'h2f4,
          12'h2fc,
          12'h380,
          12'h3fc,
          12'h400,
          12'h800,
          12'hffc
      };
      bit [31:0] status;
      bit [31:0] data;
      bit err;
      int id;
      start();

      // reset values
      read_expect(TB_ID, TB_ID_VALUE);
      read_expect(TB_STATUS, 0);
      read_expect(TB_LFSR_SEED, 32'hace1);
      read_expect(TB_AGE_LIMIT, TB_AGE_RESET);
      read_expect(TB_SCRUB_CFG, TB_SCRUB_MAX);
      read_expect(TB_HASH_KEY_LO, TB_KEY_RESET[31:0]);
      read_expect(TB_HASH_KEY_HI, TB_KEY_RESET[63:32]);
      for (int i = 0; i < 8; i++) read_expect(TB_SNAP_BASE + 12'(4 * i), 0);
      for (bit [11:0] a = TB_CMD_SIG_LO; a <= TB_CMD_ARG; a += 4) read_expect(a, 0);
      for (bit [11:0] a = TB_CMD_STATUS; a <= TB_CMD_RES_CPREV; a += 4) read_expect(a, 0);
      for (int c = 0; c < 8; c++) read_expect(TB_AR_STATUS + 12'(4 * c), 32'(TB_ARMAX_RESET));
      read_expect(TB_WIN_CFG, 16);
      read_expect(TB_TUPD_CFG, 1024);
      for (int c = 0; c < 8; c++) begin
        read_expect(cls_reg(c, TB_CLS_QMIN), 32'h4000);
        read_expect(cls_reg(c, TB_CLS_QMAX), 32'h1_0000);
        read_expect(cls_reg(c, TB_CLS_ARMIN), 32'(TB_ARMIN_RESET));
        read_expect(cls_reg(c, TB_CLS_ARMAX), 32'(TB_ARMAX_RESET));
        read_expect(cls_reg(c, TB_CLS_CTRL), 32'h644);
      end
      for (int p = 0; p < 16; p++) begin
        read_expect(prof_reg(p, 0), 32'h100);
        read_expect(prof_reg(p, 1), 0);
      end

      // write-only registers read as zero
      read_expect(TB_COMMIT, 0);
      read_expect(TB_FLUSH, 0);
      read_expect(TB_SNAP_CTRL, 0);
      read_expect(TB_CMD_CTRL, 0);

      // unmapped words, including reserved words of the class groups
      foreach (unmapped[i]) both_error(unmapped[i]);

      // read-only registers refuse writes
      write_expect(TB_ID, 0, 1);
      write_expect(TB_STATUS, 0, 1);
      for (int i = 0; i < 8; i++) write_expect(TB_SNAP_BASE + 12'(4 * i), 1, 1);
      for (bit [11:0] a = TB_CMD_STATUS; a <= TB_CMD_RES_CPREV; a += 4) write_expect(a, 1, 1);
      for (int c = 0; c < 8; c++) write_expect(TB_AR_STATUS + 12'(4 * c), 1, 1);

      // partial strobes change nothing, low address bits are ignored
      write_expect(TB_LFSR_SEED, 32'h1111, 1, 4'b0111);
      write_expect(TB_LFSR_SEED, 32'h2222, 1, 4'b0000);
      read_expect(TB_LFSR_SEED, 32'hace1);
      write_expect(TB_LFSR_SEED | 12'h3, 32'h3333);
      read_expect(TB_LFSR_SEED | 12'h2, 32'h3333);

      // out-of-range values
      write_expect(TB_WIN_CFG, 13, 1);
      write_expect(TB_WIN_CFG, 21, 1);
      write_expect(TB_WIN_CFG, 32'hffff_ffee, 0);
      read_expect(TB_WIN_CFG, 14);
      write_expect(TB_TUPD_CFG, 7, 1);
      write_expect(TB_TUPD_CFG, 8, 0);
      read_expect(TB_TUPD_CFG, 8);
      write_expect(TB_LFSR_SEED, 0, 1);
      write_expect(TB_LFSR_SEED, 32'h8000_0000, 1);
      read_expect(TB_LFSR_SEED, 32'h3333);
      write_expect(TB_AGE_LIMIT, 1, 1);
      write_expect(TB_AGE_LIMIT, 0, 1);
      if (TB_AGE_MAX < 255) write_expect(TB_AGE_LIMIT, TB_AGE_MAX + 1, 1);
      write_expect(TB_SCRUB_CFG, 3, 1);
      write_expect(TB_SCRUB_CFG, TB_SCRUB_MAX + 1, 1);
      write_expect(TB_SCRUB_CFG, 4, 0);
      read_expect(TB_SCRUB_CFG, 4);
      write_expect(TB_CMD_CTRL, 0, 1);
      write_expect(TB_CMD_CTRL, 7, 1);
      read_expect(TB_CMD_STATUS, 0);

      // reserved bits beside an in-range field
      write_expect(TB_WIN_CFG, 32'h0000_002f);
      read_expect(TB_WIN_CFG, 15);
      write_expect(TB_WIN_CFG, 32'h0000_002e);
      read_expect(TB_WIN_CFG, 14);
      write_expect(TB_TUPD_CFG, 32'h0100_0010);
      read_expect(TB_TUPD_CFG, 16);
      write_expect(TB_TUPD_CFG, 32'hff00_0008);
      read_expect(TB_TUPD_CFG, 8);
      write_expect(TB_LFSR_SEED, 32'h8000_4444);
      read_expect(TB_LFSR_SEED, 32'h4444);
      write_expect(TB_SCRUB_CFG, 32'hffff_fff5);
      read_expect(TB_SCRUB_CFG, 5);
      write_expect(TB_CMD_CTRL, {29'h1fff_ffff, TB_OP_READ});
      wait_command(status);
      check(status == 32'h0000_0002, $sformatf("read command with reserved bits set: status 0x%08h", status));
      write_expect(TB_AGE_LIMIT, 32'hffff_ff03);
      read_expect(TB_AGE_LIMIT, 3);
      wait_cycles(TB_INIT_DELAY + TB_INIT_VISITS + 10);

      // a command while one is busy
      write_expect(TB_CMD_CTRL, {29'b0, TB_OP_READ});
      write_expect(TB_CMD_CTRL, {29'b0, TB_OP_READ}, 1);
      wait_command(status);

      // a flush while one is busy
      write_expect(TB_FLUSH, 3);
      write_expect(TB_FLUSH, 5, 1);
      do read_reg(TB_STATUS, status); while (status[3]);
      write_expect(TB_FLUSH, 5);

      // shadow bank and COMMIT refused while a commit is pending
      write_expect(TB_COMMIT, 1);
      write_expect(TB_COMMIT, 1, 1);
      write_expect(TB_WIN_CFG, 15, 1);
      write_expect(TB_TUPD_CFG, 100, 1);
      write_expect(cls_reg(3, TB_CLS_QMAX), 100, 1);
      write_expect(prof_reg(9, 1), 100, 1);
      read_expect(TB_STATUS, 2, 2);
      read_expect(TB_WIN_CFG, 14);

      // static registers stay writable while pending
      write_expect(TB_LFSR_SEED, 32'h0001);
      id = env.apb_post(0, TB_LFSR_SEED, 0);
      apb_wait(id, err, data);
      check(!err && data == 1, "LFSR_SEED not writable while a commit is pending");
      write_expect(TB_AGE_LIMIT, 2);
      wait_cycles(TB_INIT_DELAY + TB_INIT_VISITS + 10);
    endtask
  endclass

  // a command and a flush marker under saturating traffic take forced slots
  class test_forced_slot extends brc_afd_test;
    function new();
      super.new("forced_slot");
    endfunction

    virtual function longint unsigned budget();
      return 40_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] status;
      longint unsigned         w;
      longint unsigned         forced;
      pool = random_pool(300);
      start();
      wait_cycles(1000);
      expect_no_forced("full load");

      for (int n = 0; n < 4; n++) begin
        command_args(pool.sigs[n], pool.classes[n], 4'(n));
        forced = env.n_forced;
        write_expect(TB_CMD_CTRL, {29'b0, (n % 2 == 0) ? TB_OP_INSTALL : TB_OP_LOOKUP});
        w = env.tcycle;
        wait_until(w + TB_SLOT_WAIT + 1);
        check(env.n_forced == forced + 1 && forced_in(w, w + TB_SLOT_WAIT) == 1, $sformatf(
              "command written in %0d: forced slots %0d, last in %0d",
              w,
              env.n_forced - forced,
              env.forced_cycles[$]
              ));
        wait_command(status);
        wait_cycles(500);
      end

      // a marker and a command waiting together: marker first
      write_expect(TB_CMD_CTRL, {29'b0, TB_OP_LOOKUP});
      write_expect(TB_FLUSH, 1);
      wait_cycles(TB_SLOT_WAIT + 10);
      pool.load = 50;
      wait_flush_done(500);
      wait_cycles(1000);
    endtask
  endclass

  // a flow sending only in alternate windows is still held to its share
  class test_drop_c_alternate extends brc_afd_test;
    function new();
      super.new("drop_c_alternate");
    endfunction

    virtual function longint unsigned budget();
      return 160_000;
    endfunction

    virtual task body();
      stim_alternate   flow;
      longint unsigned share;
      flow = new(env, 64'h5151_aaaa_0000_1234, 3'd1, 2);
      set_stim(flow);
      start(14);
      wait_window(6);
      wait_cycles(100);

      // allotment of a weight-one flow at the largest AR, per window of 2^14 cycles
      share = 64'(TB_ARMAX_RESET) >> 3;
      for (int win = 2; win <= 4; win += 2) begin
        $display("window %0d: offered %0d admitted %0d allotment %0d", win, flow.offered[win],
                 flow.admitted[win], share);
        check(flow.offered[win] > 10 * share, "flow did not overload its share");
        check(flow.admitted[win] > 0 && flow.admitted[win] < 6 * share, $sformatf(
              "window %0d: admitted %0d bytes, allotment %0d", win, flow.admitted[win], share));
      end
    endtask
  endclass

  // random traffic, sink and maintenance together: commands, flushes, commits, seeds, snapshots and resets
  class test_rand_ops extends brc_afd_test;
    function new();
      super.new("rand_ops");
    endfunction

    virtual function longint unsigned budget();
      return 420_000;
    endfunction

    task random_shadow_write();
      int unsigned c;
      c = env.rng.below(8);
      case (env.rng.below(
          7
      ))
        0: apb_ignore(prof_reg(int'(env.rng.below(16)), 0), 32'(env.rng.range(16, 1024)));
        1: apb_ignore(prof_reg(int'(env.rng.below(16)), 1), 32'(env.rng.below(32'h2_0000)));
        2:
        apb_ignore(cls_reg(int'(c), TB_CLS_CTRL), {
                   8'b0,
                   4'(env.rng.below(16)),
                   4'(env.rng.below(16)),
                   4'b0,
                   4'(env.rng.range(2, 8)),
                   4'(env.rng.range(1, 6)),
                   4'(env.rng.range(1, 6))
                   });
        3: apb_ignore(cls_reg(int'(c), TB_CLS_ARMIN), 32'(env.rng.below(32'h1000)));
        4: apb_ignore(cls_reg(int'(c), TB_CLS_ARMAX), 32'(env.rng.range(32'h1000, 32'h82_3555)));
        5: apb_ignore(TB_TUPD_CFG, 32'(env.rng.range(16, 2048)));
        default: apb_ignore(TB_WIN_CFG, 32'(env.rng.range(14, 15)));
      endcase
    endtask

    task apb_ignore(bit [11:0] addr, bit [31:0] data);
      bit err;
      apb_write(addr, data, err);
    endtask

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] data;
      bit                      err;
      pool = random_pool(1500);
      pool.fresh_percent = 5;
      pool.len_min = 0;
      pool.len_big_percent = 2;
      env.offer_withdraw = 10;
      env.offer_change = 20;
      start(14, 256);
      while (env.cyc < 380_000) begin
        int unsigned pick;
        int unsigned i;
        i = env.rng.below(pool.sigs.size());
        pick = env.rng.below(100);
        if (pick < 25) begin
          command_full(3'(env.rng.range(1, 6)), pool.sigs[i], env.rng.chance(90
                       ) ? pool.classes[i] : 3'(env.rng.below(8)), 4'(env.rng.below(16)),
                       env.rng.chance(20), 14'(env.rng.below(16384)), data);
        end else if (pick < 32) begin
          apb_write(TB_FLUSH, env.rng.below(8), err);
        end else if (pick < 50) begin
          random_shadow_write();
          if (env.rng.chance(30)) apb_ignore(TB_COMMIT, 1);
        end else if (pick < 56) begin
          apb_ignore(TB_LFSR_SEED, 32'(env.rng.range(1, 65535)));
        end else if (pick < 66) begin
          apb_ignore(TB_SNAP_CTRL, env.rng.below(8));
          for (int k = 0; k < 8; k++) read_reg(TB_SNAP_BASE + 12'(4 * k), data);
        end else if (pick < 74) begin
          int unsigned c;
          c = env.rng.below(8);
          env.q_force[c] = env.rng.chance(50);
          env.q_force_value[c] = env.rng.chance(50) ? 24'hff_ffff : 24'(env.rng.below(32'h2_0000));
        end else if (pick < 84) begin
          read_reg(TB_STATUS, data);
          read_reg(TB_AR_STATUS + 12'(4 * env.rng.below(8)), data);
          read_reg(TB_CMD_STATUS, data);
        end else if (pick < 92) begin
          case (env.rng.below(
              4
          ))
            0: env.sink.mode = RDY_ALWAYS;
            1: env.sink.set_random(env.rng.range(30, 95));
            2: env.sink.set_burst(1, 40, 1, 40);
            default: env.sink.mode = RDY_ALWAYS;
          endcase
          pool.load = env.rng.chance(50) ? 100 : env.rng.range(20, 95);
        end else if (pick < 94) begin
          apb_ignore(TB_AGE_LIMIT, 32'(env.rng.range(2, 12)));
        end else if (pick < 96) begin
          reset_pulse(env.rng.range(1, 5));
          wait_t0();
          set_window(14);
          apb_ignore(TB_COMMIT, 1);
        end
        wait_cycles(64'(env.rng.range(1, 3000)));
      end
    endtask
  endclass

  // acceptances and verdict transfers counted from the ports
  class port_count extends brc_afd_observer;
    brc_afd_env      env;
    longint unsigned accepted;
    longint unsigned transfers;

    function new(brc_afd_env test_env);
      env = test_env;
    endfunction

    virtual function void on_cycle(longint unsigned cycle);
      if (env.ports.desc_valid && env.ports.desc_ready) accepted++;
      if (env.ports.vrd_valid && env.ports.vrd_ready) transfers++;
    endfunction
  endclass

  // offers withdrawn and changed before acceptance in reset, in init sweeps, at the credit
  // limit, in forced slots and while desc_ready is high
  class test_desc_offer_change extends brc_afd_test;
    localparam longint unsigned MIN_GONE = 8;

    function new();
      super.new("desc_offer_change");
    endfunction

    virtual function longint unsigned budget();
      return 150_000;
    endfunction

    function void churn(int unsigned withdraw, int unsigned change);
      env.offer_withdraw = withdraw;
      env.offer_change   = change;
    endfunction

    // every verdict delivered and no offer left, so that a reset discards nothing
    task settle();
      churn(0, 0);
      env.desc_offer_on = 0;
      env.sink.mode = RDY_ALWAYS;
      while (env.acc_q.size() != 0 || env.desc_pending) tick();
      wait_cycles(4);
    endtask

    virtual task body();
      brc_afd_stim_pool        pool;
      port_count               count;
      bit               [31:0] status;
      pool = random_pool(64);
      pool.len_min = 0;
      count = new(env);
      env.observer = count;

      // power-on reset and init sweep
      churn(30, 40);
      start(14, 0, 24'h00_4000);

      // traffic with offers held back or replaced, up to the commit of a low fixed AR and
      // after it, so that verdicts also depend on the drop sample until the reset
      churn(20, 20);
      while (env.gen == 0) tick();
      wait_cycles(3000);

      // credit limit, the payload changed in every cycle and then at random
      env.sink.mode = RDY_NEVER;
      churn(0, 100);
      wait_cycles(200);
      check(longint'(env.acc_q.size()) == TB_CREDITS, "outstanding verdicts not at the credit limit");
      churn(30, 40);
      wait_cycles(200);
      check(longint'(env.acc_q.size()) == TB_CREDITS, "outstanding verdicts not at the credit limit");
      env.sink.set_burst(1, 20, 1, 40);
      wait_cycles(4000);
      env.sink.mode = RDY_ALWAYS;

      // forced slots; offers are never withdrawn here, because an idle cycle would take the
      // command and no slot would be forced
      churn(0, 60);
      for (int n = 0; n < 40 && env.n_offer_gone[OFFER_FORCED] < MIN_GONE; n++) begin
        command_args(pool.sigs[n], pool.classes[n], 4'(n % 16));
        write_expect(TB_CMD_CTRL, {29'b0, (n % 2 == 0) ? TB_OP_INSTALL : TB_OP_LOOKUP});
        wait_command(status);
        wait_cycles(64);
      end

      // init sweep of a key write, the payload changed in every cycle
      churn(0, 100);
      write_expect(TB_HASH_KEY_LO, 32'h0bad_cafe);
      wait_cycles(TB_INIT_DELAY + TB_INIT_VISITS + 20);

      // reset with nothing in flight, offers from its first cycle
      settle();
      reset_pulse(40);
      env.desc_offer_on = 1;
      churn(30, 40);
      wait_t0();
      wait_init_done();
      churn(20, 20);
      env.sink.set_random(70);
      wait_cycles(3000);

      settle();
      for (int k = 0; k < OFFER_CASES; k++)
        check(env.n_offer_gone[k] >= MIN_GONE, $sformatf(
              "%0d offers withdrawn or changed in case %s, expected %0d or more",
              env.n_offer_gone[k], offer_case_e'(k), MIN_GONE));
      check(env.n_discarded == 0, $sformatf("%0d descriptors discarded by a reset", env.n_discarded));
      check(env.n_verdicts == env.n_accepted, $sformatf(
            "%0d verdicts for %0d acceptances", env.n_verdicts, env.n_accepted));
      check(count.accepted == env.n_accepted && count.transfers == env.n_verdicts, $sformatf(
            "ports show %0d acceptances and %0d transfers, the scoreboard %0d and %0d",
            count.accepted, count.transfers, env.n_accepted, env.n_verdicts));
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    test_smoke              t_smoke;
    test_rand_mix           t_rand_mix;
    test_rand_mix_bp        t_rand_mix_bp;
    test_same_flow_rollover t_same_flow;
    test_alt_flows_set      t_alt;
    test_insert_hit         t_insert;
    test_full_set_shared    t_full;
    test_commit_rollover    t_commit_rollover;
    test_commit_tw_weights  t_commit_tw;
    test_backpressure       t_bp;
    test_reset_traffic      t_reset;
    test_table_cmds         t_cmds;
    test_flush_traffic      t_flush;
    test_aging              t_aging;
    test_epoch_wrap         t_wrap;
    test_ar_recover         t_ar_recover;
    test_age_limit_init     t_age_init;
    test_ar_limits_commit   t_ar_limits;
    test_ct_saturation      t_ct_sat;
    test_shadow_poll        t_shadow;
    test_apb_errors         t_apb;
    test_forced_slot        t_forced;
    test_drop_c_alternate   t_drop_c;
    test_rand_ops           t_rand_ops;
    test_desc_offer_change  t_offer;
    case (name)
      "smoke": begin
        t_smoke = new();
        return t_smoke;
      end
      "rand_mix": begin
        t_rand_mix = new();
        return t_rand_mix;
      end
      "rand_mix_bp": begin
        t_rand_mix_bp = new();
        return t_rand_mix_bp;
      end
      "same_flow_rollover": begin
        t_same_flow = new();
        return t_same_flow;
      end
      "alt_flows_set": begin
        t_alt = new();
        return t_alt;
      end
      "insert_hit": begin
        t_insert = new();
        return t_insert;
      end
      "full_set_shared": begin
        t_full = new();
        return t_full;
      end
      "commit_rollover": begin
        t_commit_rollover = new();
        return t_commit_rollover;
      end
      "commit_tw_weights": begin
        t_commit_tw = new();
        return t_commit_tw;
      end
      "backpressure": begin
        t_bp = new();
        return t_bp;
      end
      "reset_traffic": begin
        t_reset = new();
        return t_reset;
      end
      "table_cmds": begin
        t_cmds = new();
        return t_cmds;
      end
      "flush_traffic": begin
        t_flush = new();
        return t_flush;
      end
      "aging_scrub_fast": begin
        t_aging = new(name, 1);
        return t_aging;
      end
      "aging_scrub_slow": begin
        t_aging = new(name, 0);
        return t_aging;
      end
      "epoch_wrap": begin
        t_wrap = new();
        return t_wrap;
      end
      "ar_recover": begin
        t_ar_recover = new();
        return t_ar_recover;
      end
      "age_limit_init": begin
        t_age_init = new();
        return t_age_init;
      end
      "ar_limits_commit": begin
        t_ar_limits = new();
        return t_ar_limits;
      end
      "ct_saturation": begin
        t_ct_sat = new();
        return t_ct_sat;
      end
      "shadow_poll": begin
        t_shadow = new();
        return t_shadow;
      end
      "apb_errors": begin
        t_apb = new();
        return t_apb;
      end
      "forced_slot": begin
        t_forced = new();
        return t_forced;
      end
      "drop_c_alternate": begin
        t_drop_c = new();
        return t_drop_c;
      end
      "rand_ops": begin
        t_rand_ops = new();
        return t_rand_ops;
      end
      "desc_offer_change": begin
        t_offer = new();
        return t_offer;
      end
      default: return null;
    endcase
  endfunction
endpackage
