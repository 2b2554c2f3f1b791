/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package brc_afd_cov_tests_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;

  // windows of 2^17 to 2^20 cycles run to their boundaries under a fixed share, then back to 2^14
  class test_long_windows extends brc_afd_test;
    function new();
      super.new("long_windows");
    endfunction

    virtual function longint unsigned budget();
      return 2_300_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] status;
      int unsigned             ks      [5] = '{17, 18, 19, 20, 14};
      pool = new(seed);
      pool.add_flow(64'h5eed_0000_0000_0019, 3'd2);
      pool.add_random_flows(40);
      pool.load = 15;
      set_stim(pool);

      start(ks[0], 0, 24'h02_0000);
      for (int i = 0; i < 5; i++) begin
        wait_window(64'(i + 1));
        check(env.win_k == ks[i], $sformatf("window of 2^%0d not reached", ks[i]));
        wait_cycles(TB_LATENCY + 2);
        command_full(TB_OP_LOOKUP, pool.sigs[0], 3'd2, 0, 0, 0, status);
        read_reg(TB_STATUS, status);
        if (i < 4) begin
          set_window(ks[i+1]);
          write_expect(TB_COMMIT, 1);
        end
      end
      wait_window(6);
      command_full(TB_OP_LOOKUP, pool.sigs[0], 3'd2, 0, 0, 0, status);
      check(env.n_drop != 0, "no drop against the fixed share");
    endtask
  endclass

  // AR pushed down to an ARMIN of one byte step, then climbing by the minimum step
  class test_ar_min_step extends brc_afd_test;
    function new();
      super.new("ar_min_step");
    endfunction

    virtual function longint unsigned budget();
      return 100_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] ar;
      pool = random_pool(200);
      pool.load = 40;

      // inc shift 15, dec shift 1, average shift 2
      wait_t0();
      for (int c = 0; c < 8; c++) begin
        write_expect(cls_reg(c, TB_CLS_ARMIN), 32'd1);
        write_expect(cls_reg(c, TB_CLS_CTRL), 32'h0000_021f);
      end
      start(14, 16);
      wait_window(1);
      wait_cycles(TB_LATENCY + 2);

      force_depths(24'hff_ffff);
      wait_cycles(3000);
      for (int c = 0; c < 8; c++) read_reg(TB_AR_STATUS + 12'(4 * c), ar);
      for (int c = 0; c < 8; c++)
        check(env.model.get_ar(c) == 24'd1, $sformatf("class %0d AR 0x%06h, not at ARMIN", c, env.model.get_ar(c)));

      foreach (env.q_force[c]) env.q_force_value[c] = 0;
      for (int n = 0; n < 20; n++) begin
        wait_cycles(40);
        read_reg(TB_AR_STATUS + 12'(4 * (n % 8)), ar);
      end
      check(env.model.get_ar(0) > 24'd1 && env.model.get_ar(0) < 24'h100, $sformatf(
            "class 0 AR 0x%06h after the queue emptied, expected a slow climb", env.model.get_ar(0)));
      foreach (env.q_force[c]) env.q_force[c] = 0;
      wait_cycles(500);
    endtask
  endclass

  // a scrub pass under saturating traffic misses its deadline and forces every fourth cycle
  class test_scrub_forced extends brc_afd_test;
    function new();
      super.new("scrub_forced");
    endfunction

    virtual function longint unsigned budget();
      return 520_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [31:0] status;
      longint unsigned         forced_start;
      longint unsigned         deadline;
      longint unsigned         gap_min;
      int                      first;
      pool = random_pool(300);
      wait_t0();
      write_expect(TB_SCRUB_CFG, 4);
      start(14);

      // pass starts after the boundary into epoch 16, its deadline is 4 windows later
      wait_window(16);
      forced_start = env.n_forced;
      wait_window(20);
      deadline = env.boundaries[19];
      check(env.n_forced == forced_start, $sformatf(
            "%0d forced slots before the scrub deadline", env.n_forced - forced_start));
      wait_cycles(4 * TB_INIT_VISITS + 2000);
      read_reg(TB_STATUS, status);

      first = -1;
      gap_min = '1;
      foreach (env.forced_cycles[i]) begin
        if (env.forced_cycles[i] > deadline) begin
          if (first >= 0 && env.forced_cycles[i] - env.forced_cycles[i-1] < gap_min)
            gap_min = env.forced_cycles[i] - env.forced_cycles[i-1];
          if (first < 0) first = i;
        end
      end
      check(first >= 0, "no forced slot after the scrub deadline");
      check(gap_min >= 4, $sformatf("forced slots %0d cycles apart, expected every fourth cycle", gap_min));
      check(env.n_forced - forced_start <= TB_INIT_VISITS, $sformatf(
            "%0d forced slots for one scrub pass", env.n_forced - forced_start));
      check(status[4] == 0, "scrub pass still active long after its forced slots");
    endtask
  endclass

  // install evicting a flow whose descriptors are still in the pipeline, then a delete of the same kind
  class test_evict_in_flight extends brc_afd_test;
    function new();
      super.new("evict_in_flight");
    endfunction

    virtual function longint unsigned budget();
      return 40_000;
    endfunction

    virtual task body();
      brc_afd_stim_list        list;
      bit               [63:0] sigs   [$];
      bit               [31:0] status;
      list = new();
      set_stim(list);
      start(14, 0, 24'h00_4000);
      sigs_in_set(TB_KEY_RESET, 12'd777, 6, sigs);

      // fill the set, way 0 first
      for (int i = 0; i < 4; i++) list.add(sigs[i], 3'd4, 14'(100 + i), 2);
      wait_cycles(200);

      // flow of way 1 in every cycle while a delete of it waits for its forced slot
      for (int i = 0; i < 300; i++) list.add(sigs[1], 3'd4, 14'd300);
      wait_cycles(20);
      command_full(TB_OP_DELETE, sigs[1], 3'd4, 0, 0, 0, status);
      while (!list.empty()) tick();
      wait_cycles(100);

      // flow of way 0 in every cycle while an install of a new flow waits, so the install evicts it
      for (int i = 0; i < 300; i++) list.add(sigs[0], 3'd4, 14'd700);
      list.add(sigs[5], 3'd4, 14'd64);
      wait_cycles(20);
      command_full(TB_OP_INSTALL, sigs[4], 3'd4, 4'd2, 0, 0, status);
      while (!list.empty()) tick();
      wait_cycles(100);

      command_full(TB_OP_LOOKUP, sigs[0], 3'd4, 0, 0, 0, status);
      command_full(TB_OP_LOOKUP, sigs[4], 3'd4, 0, 0, 0, status);
      command_full(TB_OP_LOOKUP, sigs[1], 3'd4, 0, 0, 0, status);
      check(env.n_shared != 0, "evicted flow never fell back to its shared entry");
    endtask
  endclass

  // install into a full set of live unpinned flows, and its command status
  class test_install_evict_status extends brc_afd_test;
    function new();
      super.new("install_evict_status");
    endfunction

    virtual function longint unsigned budget();
      return 20_000;
    endfunction

    virtual task body();
      brc_afd_stim_list        list;
      bit               [63:0] sigs   [$];
      bit               [31:0] status;
      list = new();
      set_stim(list);
      start();
      sigs_in_set(TB_KEY_RESET, 12'd42, 5, sigs);
      for (int i = 0; i < 4; i++) list.add(sigs[i], 3'd1, 14'd64, 2);
      wait_cycles(100);
      command_full(TB_OP_INSTALL, sigs[4], 3'd1, 4'd1, 0, 0, status);
      check(env.model.find_flow(sigs[0], 3'd1) < 0, "install did not evict way 0");
    endtask
  endclass

  // every shadow register drawn at random, including zero shifts, crossed limits and long update
  // periods, and committed under traffic with forced queue depths
  class test_rand_config extends brc_afd_test;
    function new();
      super.new("rand_config");
    endfunction

    virtual function longint unsigned budget();
      return 600_000;
    endfunction

    function bit [23:0] pick24(brc_afd_rng rng);
      return 24'(rng.next64() >> (40 + rng.below(24)));
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      brc_afd_rng              rng;
      bit               [31:0] data;
      bit               [31:0] status;
      bit               [23:0] armin;
      bit               [23:0] armax;
      rng = new(seed * 11 + 7);
      pool = random_pool(600);
      pool.fresh_percent = 5;
      pool.len_big_percent = 2;
      start();

      for (int round = 0; round < 6; round++) begin
        // shadow bank
        set_window(14 + rng.below(2));
        write_expect(TB_TUPD_CFG, rng.chance(70) ? rng.range(16, 4096) : rng.range(4097, 32'hff_ffff));
        for (int c = 0; c < 8; c++) begin
          armin = pick24(rng);
          armax = pick24(rng);
          if (rng.chance(70) && armin > armax) {armin, armax} = {armax, armin};
          write_expect(cls_reg(c, TB_CLS_QMIN), {8'(rng.next64()), pick24(rng)});
          write_expect(cls_reg(c, TB_CLS_QMAX), {8'(rng.next64()), pick24(rng)});
          write_expect(cls_reg(c, TB_CLS_ARMIN), {8'(rng.next64()), armin});
          write_expect(cls_reg(c, TB_CLS_ARMAX), {8'(rng.next64()), armax});
          write_expect(cls_reg(c, TB_CLS_CTRL), 32'(rng.next64()));
        end
        for (int p = 0; p < 16; p++) begin
          write_expect(prof_reg(p, 0), rng.chance(50) ? 32'(rng.range(16'h40, 16'h400)) : 32'(rng.next64()));
          write_expect(prof_reg(p, 1), 32'(rng.next64() >> rng.below(64)));
        end
        for (int c = 0; c < 8; c++) read_reg(cls_reg(c, TB_CLS_CTRL), data);
        commit_now();

        // traffic, commands and forced depths until the next window
        pool.load = rng.range(30, 100);
        for (int c = 0; c < 8; c++) begin
          env.q_force[c] = rng.chance(40);
          env.q_force_value[c] = rng.chance(30) ? 24'hff_ffff : pick24(rng);
        end
        for (int n = 0; n < 4; n++) begin
          int unsigned i;
          i = rng.below(pool.sigs.size());
          command(TB_OP_INSTALL, pool.sigs[i], pool.classes[i], 4'(rng.below(16)), rng.chance(30), 0, status);
          i = rng.below(pool.sigs.size());
          command(TB_OP_SETPROF, pool.sigs[i], pool.classes[i], 4'(rng.below(16)), 0, 0, status);
        end
        wait_window(window_index() + 1);
        for (int c = 0; c < 8; c++) read_reg(TB_AR_STATUS + 12'(4 * c), data);
        read_reg(TB_STATUS, data);
      end
      foreach (env.q_force[c]) env.q_force[c] = 0;
      check(env.n_drop != 0 && env.n_admit != 0, "random configurations gave no mix of verdicts");
    endtask
  endclass

  // four ways and the shared entry of one set counted to saturation, then carried into cprev
  class test_saturate_ways extends brc_afd_test;
    function new();
      super.new("saturate_ways");
    endfunction

    virtual function longint unsigned budget();
      return 450_000;
    endfunction

    virtual task body();
      brc_afd_stim_pool        pool;
      bit               [63:0] sigs   [$];
      bit               [31:0] status;
      pool = new(seed);
      sigs_in_set(TB_KEY_RESET, 12'h5a5, 5, sigs);
      foreach (sigs[i]) pool.add_flow(sigs[i], 3'd3);
      pool.order = POOL_ROUND_ROBIN;
      pool.len_min = 16383;
      pool.len_max = 16383;
      pool.enabled = 0;
      set_stim(pool);
      start(18);
      wait_window(1);
      wait_cycles(TB_LATENCY + 2);
      pool.enabled = 1;

      // 2^28 bytes take about 16,400 maximum-length descriptors of each flow
      wait_cycles(100_000);
      for (int i = 0; i < 4; i++) command_full(TB_OP_LOOKUP, sigs[i], 3'd3, 0, 0, 0, status);
      wait_window(2);
      wait_cycles(200);
      for (int i = 0; i < 4; i++) command_full(TB_OP_LOOKUP, sigs[i], 3'd3, 0, 0, 0, status);
      check(env.n_shared != 0, "fifth flow never charged to the shared entry");
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    test_long_windows   t_long;
    test_ar_min_step    t_ar_min;
    test_scrub_forced   t_scrub;
    test_evict_in_flight t_evict;
    test_install_evict_status t_evict_status;
    test_rand_config t_rand_config;
    test_saturate_ways t_saturate;
    case (name)
      "long_windows": begin
        t_long = new();
        return t_long;
      end
      "ar_min_step": begin
        t_ar_min = new();
        return t_ar_min;
      end
      "scrub_forced": begin
        t_scrub = new();
        return t_scrub;
      end
      "evict_in_flight": begin
        t_evict = new();
        return t_evict;
      end
      "install_evict_status": begin
        t_evict_status = new();
        return t_evict_status;
      end
      "rand_config": begin
        t_rand_config = new();
        return t_rand_config;
      end
      "saturate_ways": begin
        t_saturate = new();
        return t_saturate;
      end
      default: return null;
    endcase
  endfunction
endpackage
