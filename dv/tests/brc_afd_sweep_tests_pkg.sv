/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package brc_afd_sweep_tests_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;

  typedef struct {
    longint unsigned at;
    bit              err;
    bit [31:0]       data;
  } sweep_access_t;

  // the scoreboard checks every access, so these tests check only that their accesses straddled
  // the event they aim at
  virtual class sweep_test extends brc_afd_test;
    localparam longint unsigned WINDOW = 64'd1 << 14;
    localparam longint unsigned LATE_BOUND = 12 * 4104;

    brc_afd_stim_pool pool;

    // accesses of the last poll or write run, with the cycle each was carried out in
    sweep_access_t    seen      [$];
    longint           first_ok;
    int               refused_before;
    longint           rise;
    longint           fall;

    function new(string test_name);
      super.new(test_name);
    endfunction

    function void make_pool(int unsigned load);
      pool = new(seed);
      pool.add_random_flows(400);
      pool.load = load;
      pool.enabled = load != 0;
      set_stim(pool);
    endfunction

    // returns after the tick of cycle T0-3, so that an access posted now is carried out in T0
    task wait_t0_minus3();
      while (!(env.in_reset && env.drv.rst_n && !env.rst_history[0])) tick();
    endtask

    task collect(int ids[$]);
      bit        err;
      bit [31:0] data;
      seen.delete();
      foreach (ids[i]) begin
        sweep_access_t a;
        apb_wait(ids[i], err, data);
        a.at   = env.apb_rsp[ids[i]].complete_cycle - 1;
        a.err  = err;
        a.data = data;
        seen.push_back(a);
      end
    endtask

    // STATUS read back to back, the first set up in cycle from; stops margin cycles after bit b
    // has been seen high and then low, or once the cycle passes limit
    task poll_status(longint unsigned from, int b, longint unsigned margin, longint unsigned limit);
      int ids   [$];
      int checked;
      rise = -1;
      fall = -1;
      checked = 0;
      wait_until(from - 2);
      ids.push_back(env.apb_post(0, TB_STATUS, 0, 4'hf, longint'(from)));
      while (env.tcycle < limit && !(fall >= 0 && env.tcycle >= fall + margin)) begin
        tick();
        while (checked < ids.size() && env.apb_rsp[ids[checked]].done) begin
          bit level;
          level = env.apb_rsp[ids[checked]].rdata[b];
          if (level && rise < 0) rise = longint'(env.apb_rsp[ids[checked]].complete_cycle) - 1;
          if (!level && rise >= 0 && fall < 0)
            fall = longint'(env.apb_rsp[ids[checked]].complete_cycle) - 1;
          checked++;
        end
        if (env.apb_q.size() == 0) ids.push_back(env.apb_post(0, TB_STATUS, 0));
      end
      collect(ids);
    endtask

    // STATUS read back to back over a fixed span of setup cycles
    task poll_span(longint unsigned from, longint unsigned to);
      int ids[$];
      wait_until(from - 2);
      ids.push_back(env.apb_post(0, TB_STATUS, 0, 4'hf, longint'(from)));
      while (env.tcycle < to) begin
        tick();
        if (env.apb_q.size() == 0) ids.push_back(env.apb_post(0, TB_STATUS, 0));
      end
      collect(ids);
    endtask

    // FLUSH written back to back, the first set up in cycle from, until after more writes have
    // followed the first accepted one or the cycle passes limit
    task flush_writes(longint unsigned from, bit [2:0] cls, int after, longint unsigned limit);
      int ids[$];
      int checked;
      int since;
      first_ok = -1;
      refused_before = 0;
      checked = 0;
      since = 0;
      wait_until(from - 2);
      ids.push_back(env.apb_post(1, TB_FLUSH, 32'(cls), 4'hf, longint'(from)));
      while (env.tcycle < limit && !(first_ok >= 0 && since >= after)) begin
        tick();
        while (checked < ids.size() && env.apb_rsp[ids[checked]].done) begin
          if (first_ok >= 0) since++;
          else if (env.apb_rsp[ids[checked]].err) refused_before++;
          else first_ok = longint'(env.apb_rsp[ids[checked]].complete_cycle) - 1;
          checked++;
        end
        if (env.apb_q.size() == 0 && !(first_ok >= 0 && since + 1 >= after))
          ids.push_back(env.apb_post(1, TB_FLUSH, 32'(cls)));
      end
      collect(ids);
    endtask

    // the seed moves the reads of a run against the APB rhythm, so that three seeds cover every
    // cycle of a status edge
    function longint unsigned phase();
      return seed % 3;
    endfunction

    function bit first_seen(int b);
      return seen.size() != 0 && seen[0].data[b];
    endfunction

    function bit any_seen(int b);
      foreach (seen[i]) if (seen[i].data[b]) return 1;
      return 0;
    endfunction

    function bit all_seen(int b);
      foreach (seen[i]) if (!seen[i].data[b]) return 0;
      return seen.size() != 0;
    endfunction

    // no forced slot from the start of a pass to t0+3, and forced slots in t0+4 and t0+8
    function bit late_from(longint unsigned start, longint unsigned t0);
      return forced_in(start, t0 + 3) == 0 && forced_in(t0 + 4, t0 + 4) == 1 &&
          forced_in(t0 + 8, t0 + 8) == 1;
    endfunction

    // a pass that runs throughout from start, with its first forced slots in t0+4 and t0+8
    task expect_late(longint unsigned start, longint unsigned t0, string what);
      poll_span(env.tcycle + 2, t0 + 2000);
      check(all_seen(4) && late_from(start, t0), $sformatf(
            "%s: SCRUB_ACTIVE high throughout %0b, forced slots in %0d to %0d: %0d, expected late from %0d",
            what, all_seen(4), start, t0 + 8, forced_in(start, t0 + 8), t0 + 1));
    endtask

    // a pass late from t0+1 that ends within its bound
    task expect_end(longint unsigned t0, string what);
      poll_status(env.tcycle + 2, 4, 300, t0 + LATE_BOUND + 2000);
      check(fall >= 0 && fall <= longint'(t0 + LATE_BOUND + 8), $sformatf(
            "%s, late from %0d: SCRUB_ACTIVE fell in %0d", what, t0 + 1, fall));
    endtask

    // cycle of the first read of the last run that saw bit b low after high, or -1
    function longint fall_of(int b);
      bit high;
      foreach (seen[i]) begin
        if (seen[i].data[b]) high = 1;
        else if (high) return longint'(seen[i].at);
      end
      return -1;
    endfunction
  endclass

  // FLUSH writes and STATUS reads back to back across the last visit of a flush sweep, at each of
  // the three phases of the APB rhythm, with idle slots or a descriptor in every cycle
  class test_flush_end extends sweep_test;
    bit saturate;

    function new(string test_name, bit saturated);
      super.new(test_name);
      saturate = saturated;
    endfunction

    virtual function longint unsigned budget();
      return saturate ? 900_000 : 80_000;
    endfunction

    // last visit of the sweep behind the marker, from the pace of this test's own traffic
    function longint unsigned last_visit(longint unsigned marker);
      return marker + (saturate ? TB_SLOT_WAIT * 4096 : 4096);
    endfunction

    virtual task body();
      longint unsigned marker;
      longint unsigned limit;
      int              cls;

      make_pool(saturate ? 100 : 0);
      start();
      wait_cycles(500);
      cls = 0;
      write_expect(TB_FLUSH, 0);
      wait_cycles(TB_SLOT_WAIT + 2);
      marker = env.model.flush_marker();

      for (int run = 0; run < 6; run++) begin
        longint unsigned from;
        longint unsigned previous;
        cls = (cls + 3) % 8;
        from = last_visit(marker) - 15 + 64'(run % 3);
        limit = last_visit(marker) + 300;
        if (run < 3) begin
          poll_status(from, 3, 12, limit);
          check(first_seen(3) && fall >= 0, $sformatf(
                "run %0d: reads from %0d did not see FLUSH_BUSY fall (first 0x%08h, fall %0d)",
                run, from + 1, seen[0].data, fall));
          write_expect(TB_FLUSH, 32'(cls));
        end else begin
          flush_writes(from, 3'(cls), 4, limit);
          check(refused_before > 0 && first_ok >= 0, $sformatf(
                "run %0d: writes from %0d: %0d refused, first accepted in %0d", run, from + 1,
                refused_before, first_ok));
        end
        previous = marker;
        wait_cycles(TB_SLOT_WAIT + 2);
        marker = env.model.flush_marker();
        check(marker > previous, $sformatf("run %0d: no marker after the accepted flush", run));
      end
      pool.enabled = 1;
      pool.load = 50;
      poll_status(env.tcycle + 3, 3, 12, env.tcycle + 40_000);
    endtask
  endclass

  // a flush written during an init sweep: after reset, between a key write and its sweep, in the
  // middle of an AGE_LIMIT sweep and in a sweep that is then restarted, and flush sweeps cut
  // short by an init sweep
  class test_flush_init extends sweep_test;
    function new();
      super.new("flush_init");
    endfunction

    virtual function longint unsigned budget();
      return 160_000;
    endfunction

    virtual task body();
      longint unsigned w;
      int              id;
      bit              err;
      bit       [31:0] data;

      make_pool(0);

      // flush carried out in T0, while the power-on sweep runs
      wait_t0_minus3();
      id = env.apb_post(1, TB_FLUSH, 32'd2);
      wait_t0();
      poll_status(2 + phase(), 3, 30, 3 * TB_INIT_VISITS);
      apb_wait(id, err, data);
      check(!err && env.apb_rsp[id].complete_cycle == 1, "FLUSH in T0 refused or late");
      check(first_seen(0) && first_seen(3) && fall > longint'(TB_INIT_VISITS), $sformatf(
            "power-on: FLUSH_BUSY fell in %0d", fall));

      // flush written between a key write and the start of its sweep, under traffic
      pool.enabled = 1;
      pool.load = 50;
      wait_cycles(1000);
      write_expect(TB_HASH_KEY_LO, 32'h1357_9bdf);
      w = env.tcycle;
      id = post_write_at(w + 6, TB_FLUSH, 32'd5);
      poll_status(w + 7 + phase(), 3, 30, w + 30_000);
      apb_wait(id, err, data);
      check(!err, "FLUSH before the key sweep started refused");
      check(first_seen(0) && first_seen(3) && fall > longint'(w + TB_INIT_DELAY + TB_INIT_VISITS),
            $sformatf("key sweep: FLUSH_BUSY fell in %0d", fall));

      // flush written in the middle of an AGE_LIMIT sweep
      wait_cycles(1000);
      write_expect(TB_AGE_LIMIT, 32'd6);
      w = env.tcycle;
      poll_span(w + 2 + phase(), w + 2000);
      write_expect(TB_FLUSH, 32'd7);
      poll_status(env.tcycle + 2, 3, 30, env.tcycle + 30_000);
      check(first_seen(0) && first_seen(3) && fall > longint'(w + TB_INIT_DELAY + TB_INIT_VISITS),
            $sformatf("age sweep: FLUSH_BUSY fell in %0d", fall));

      // flush sweep ended by a key sweep: STATUS before the request, FLUSH written back to back
      // from the request until one is accepted, then STATUS until that flush has finished
      wait_cycles(1000);
      write_expect(TB_FLUSH, 32'd1);
      poll_span(env.tcycle + 2, env.tcycle + 1500);
      check(first_seen(3), "flush sweep not running before the key write");
      write_expect(TB_HASH_KEY_HI, 32'h2468_ace0);
      w = env.tcycle;
      flush_writes(w + 2 + phase(), 3'd3, 6, w + 200);
      check(refused_before > 0 && first_ok >= 0 && first_ok < longint'(w + TB_INIT_DELAY + 20),
            $sformatf("key sweep over a flush sweep: %0d writes refused, first accepted in %0d",
                      refused_before, first_ok));
      poll_status(env.tcycle + 2, 3, 30, env.tcycle + 40_000);
      check(first_seen(0) && first_seen(3) && fall > longint'(w + TB_INIT_DELAY + TB_INIT_VISITS),
            $sformatf("flush written in the key sweep: FLUSH_BUSY fell in %0d", fall));

      // flush sweep ended by an AGE_LIMIT sweep, with STATUS polled across its start
      wait_cycles(500);
      write_expect(TB_FLUSH, 32'd4);
      poll_span(env.tcycle + 2, env.tcycle + 900);
      write_expect(TB_AGE_LIMIT, 32'd5);
      w = env.tcycle;
      poll_span(w + 2 + phase(), w + 60);
      check(first_seen(0) && first_seen(3) && fall_of(3) > longint'(w + 1) &&
                fall_of(3) < longint'(w + 60), $sformatf(
            "age sweep over a flush sweep: FLUSH_BUSY fell in %0d", fall_of(3)));
      poll_status(env.tcycle + 2, 0, 30, env.tcycle + 30_000);
      check(first_seen(0) && fall >= 0, "AGE_LIMIT sweep not seen to finish");

      // flush written inside an init sweep that a key write then restarts
      wait_cycles(500);
      write_expect(TB_AGE_LIMIT, 32'd7);
      poll_span(env.tcycle + 2, env.tcycle + 1000);
      write_expect(TB_FLUSH, 32'd6);
      poll_span(env.tcycle + 2, env.tcycle + 500);
      write_expect(TB_HASH_KEY_LO, 32'h0f1e_2d3c);
      w = env.tcycle;
      poll_status(w + 2 + phase(), 3, 30, w + 40_000);
      check(first_seen(0) && first_seen(3) && fall >= 0, $sformatf(
            "flush across a restarted init sweep: FLUSH_BUSY fell in %0d", fall));
      wait_cycles(500);
    endtask
  endclass

  // STATUS read back to back across a whole scrub pass: idle, at partial load with a flush and a
  // command in the pass, or under a descriptor in every cycle until the pass is late, with a flush
  // sweep that gives way to it in the cycles it forces
  class test_scrub_poll extends sweep_test;
    int unsigned load;

    function new(string test_name, int unsigned percent);
      super.new(test_name);
      load = percent;
    endfunction

    virtual function longint unsigned budget();
      return 700_000;
    endfunction

    virtual task body();
      longint unsigned boundary;
      longint unsigned limit;
      longint unsigned late;
      bit       [31:0] status;

      make_pool(load);
      wait_t0();
      write_expect(TB_SCRUB_CFG, 4);
      start(14);

      // a pass starts after the boundary into epoch 16 and has 4 windows before its deadline
      wait_window(15);
      boundary = env.next_boundary();
      limit = boundary + 5 * (64'd1 << 14) + 4 * TB_INIT_VISITS;
      if (load == 60) begin
        poll_span(boundary - 40 + phase(), boundary + 1500);
        check(seen[$].data[4], "scrub pass not active 1,500 cycles after its boundary");
        command(TB_OP_LOOKUP, pool.sigs[0], pool.classes[0], 0, 0, 0, status);
        write_expect(TB_FLUSH, 32'(pool.classes[1]));
        poll_status(env.tcycle + 2, 3, 30, limit);
        poll_status(env.tcycle + 2, 4, 300, limit);
        check(first_seen(4) && fall >= 0, $sformatf("pass after the flush: SCRUB_ACTIVE fell in %0d",
                                                    fall));
      end else if (load == 100) begin
        late = boundary + 1 + 4 * (64'd1 << 14);
        poll_span(boundary - 40 + phase(), late + 1000);
        check(!first_seen(4) && seen[$].data[4], "pass not seen to start, or over before its deadline");
        write_expect(TB_FLUSH, 32'd3);
        poll_status(env.tcycle + 2, 4, 300, limit);
        check(first_seen(3) && fall > longint'(late), $sformatf(
              "late pass with a flush sweep: SCRUB_ACTIVE fell in %0d", fall));
        poll_status(env.tcycle + 2, 3, 30, env.tcycle + 200_000);
        check(first_seen(3) && fall >= 0, "flush sweep after the late pass not seen to finish");
      end else begin
        poll_status(boundary - 40 + phase(), 4, 300, limit);
        check(!first_seen(4) && rise >= 0 && fall >= 0, $sformatf(
              "SCRUB_ACTIVE around the boundary in %0d: rose in %0d, fell in %0d", boundary, rise,
              fall));
      end
    endtask
  endclass

  // a late pass under full load held to a few visits by init sweeps restarted back to back, so
  // that it still runs when the pass of epoch 32 replaces it; SCRUB_CFG = 5 is written while it
  // runs, and the new pass keeps the period of the pass it replaces
  class test_scrub_replace extends sweep_test;
    function new();
      super.new("scrub_replace");
    endfunction

    virtual function longint unsigned budget();
      return 950_000;
    endfunction

    virtual task body();
      longint unsigned next_pass;
      longint unsigned b48;
      longint unsigned quiet_from;
      longint unsigned t0;
      int              restarts;
      int              around;
      bit              all_high;

      make_pool(100);
      wait_t0();
      write_expect(TB_SCRUB_CFG, 4);
      start(14);
      wait_window(1);
      next_pass = env.boundaries[0] + 31 * WINDOW;

      // the pass of epoch 16 is late from epoch 20 on; only the cycles after each restart
      // request, which make no init visit, are left to it
      wait_window(20);
      wait_cycles(200);
      write_expect(TB_SCRUB_CFG, 5);
      restarts = 0;
      around = 0;
      all_high = 1;
      while (env.tcycle < next_pass + 200) begin
        write_expect(TB_AGE_LIMIT, 32'(4 + restarts % 4));
        restarts++;
        poll_span(env.tcycle + 2, env.tcycle + 2000);
        foreach (seen[i])
        if (seen[i].at + 30 >= next_pass && seen[i].at <= next_pass + 30) begin
          around++;
          if (!seen[i].data[4] || !seen[i].data[0]) all_high = 0;
        end
      end
      check(restarts >= 90 && around >= 15 && all_high, $sformatf(
            "%0d restarts, %0d reads around %0d, SCRUB_ACTIVE and INIT_BUSY high in all: %0b",
            restarts, around, next_pass, all_high));

      // the replacing pass keeps P = 4 of the pass it replaces, although SCRUB_CFG is 5, so it is
      // late from epoch 36, not 40, and ends within its bound
      quiet_from = env.init_to + 1;
      t0 = next_pass + 1 + 4 * WINDOW;
      expect_late(quiet_from, t0, "pass of epoch 32");
      expect_end(t0, "replacing pass");

      // with no pass running, SCRUB_CFG = 5 decides the next start, so none at epoch 48
      b48 = next_pass + 16 * WINDOW;
      poll_span(b48 - 40 + phase(), b48 + 2000);
      check(seen.size() != 0 && !any_seen(4), $sformatf(
            "SCRUB_ACTIVE seen high around the boundary into epoch 48 in %0d", b48));
    endtask
  endclass

  // SCRUB_CFG written while passes run under full load, with STATUS read back to back: raised to 5
  // before the pass of epoch 16 turns late and to 6 while it is late, 5 once it has ended, which
  // starts the pass of epoch 32 with P = 5, and lowered to 4 in that pass, which starts the pass of
  // epoch 48; every pass keeps the period it started with
  class test_scrub_cfg extends sweep_test;
    function new();
      super.new("scrub_cfg_write");
    endfunction

    virtual function longint unsigned budget();
      return 900_000;
    endfunction

    virtual task body();
      longint unsigned b16;
      longint unsigned b32;
      longint unsigned b48;
      longint unsigned t0;
      longint unsigned w_raise;

      make_pool(100);
      wait_t0();
      write_expect(TB_SCRUB_CFG, 4);
      start(14);

      // the pass of epoch 16 makes no visit under full load until it is late
      wait_window(15);
      b16 = env.next_boundary();
      poll_span(b16 - 40 + phase(), b16 + 2 * WINDOW);
      check(!first_seen(4) && seen[$].data[4], "pass of epoch 16 not seen to start");

      // raised to 5 in epoch 18, the pass keeps P = 4 and is late from epoch 20
      write_expect(TB_SCRUB_CFG, 5);
      t0 = b16 + 1 + 4 * WINDOW;
      expect_late(b16, t0, "SCRUB_CFG = 5 in epoch 18");

      // raised to 6 while late: the pass stays late and ends within its bound
      write_expect(TB_SCRUB_CFG, 6);
      w_raise = env.tcycle;
      expect_end(t0, "late pass after SCRUB_CFG = 6");
      check(forced_in(w_raise + 1, w_raise + 400) >= 90, $sformatf(
            "late pass after SCRUB_CFG = 6: %0d forced slots after the write",
            forced_in(w_raise + 1, w_raise + 400)));

      // 5 with no pass running starts the pass of epoch 32 with P = 5
      write_expect(TB_SCRUB_CFG, 5);
      wait_window(31);
      b32 = env.next_boundary();
      poll_span(b32 - 40 + phase(), b32 + 2 * WINDOW);
      check(!first_seen(4) && seen[$].data[4], "pass of epoch 32 not seen to start");

      // lowered to 4 in epoch 34, the pass keeps P = 5 and is late from epoch 40, not 36
      write_expect(TB_SCRUB_CFG, 4);
      t0 = b32 + 1 + 8 * WINDOW;
      expect_late(b32, t0, "SCRUB_CFG = 4 in epoch 34");
      expect_end(t0, "late pass of epoch 32");

      // with no pass running, SCRUB_CFG = 4 starts a pass at epoch 48
      pool.load = 60;
      wait_window(47);
      b48 = env.next_boundary();
      poll_span(b48 - 40 + phase(), b48 + 3000);
      check(!first_seen(4) && seen[$].data[4], "pass of epoch 48 not seen to start");
      poll_status(env.tcycle + 2, 4, 300, env.tcycle + 30_000);
      check(fall >= 0 && forced_in(b48, env.tcycle) == 0, $sformatf(
            "pass of epoch 48 at 60%% load: SCRUB_ACTIVE fell in %0d, %0d forced slots", fall,
            forced_in(b48, env.tcycle)));
    endtask
  endclass

  // one flow queued ahead of the pool, and the verdicts of that flow
  class stim_flow_pool extends brc_afd_stim;
    brc_afd_stim_list        flow;
    brc_afd_stim_pool        pool;
    bit               [63:0] sig;
    bit               [ 2:0] cls;
    int                      verdicts;
    bit                      last_admit;
    bit                      last_shared;
    bit               [13:0] last_flow;
    bit               [13:0] last_len;

    function new(brc_afd_stim_pool background, bit [63:0] flow_sig, bit [2:0] flow_cls);
      flow = new();
      pool = background;
      sig  = flow_sig;
      cls  = flow_cls;
    endfunction

    function void send(int n, bit [13:0] len);
      for (int i = 0; i < n; i++) flow.add(sig, cls, len);
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig_out,
                              output bit [2:0] cls_out, output bit [13:0] len);
      if (!flow.empty()) return flow.next(cycle, sig_out, cls_out, len);
      return pool.next(cycle, sig_out, cls_out, len);
    endfunction

    virtual function void on_verdict(longint unsigned cycle, bit [63:0] sig_in, bit [2:0] cls_in,
                                     bit [13:0] len, bit admit, bit shared, bit [13:0] flow_in);
      if (sig_in != sig || cls_in != cls) return;
      verdicts++;
      last_admit  = admit;
      last_shared = shared;
      last_flow   = flow_in;
      last_len    = len;
    endfunction
  endclass

  // SCRUB_CFG written to 4 in the boundary cycle into every odd multiple of 16 and to 5 three
  // cycles later, under a descriptor in every cycle, while a pinned flow of class 3 stays silent
  // for a whole epoch horizon after a burst far above its allotment
  class test_scrub_cfg_starve extends sweep_test;
    localparam bit [2:0] C = 3'd3;
    localparam bit [23:0] ARMAX = 24'h00_8000;
    localparam int BURST = 200;
    localparam bit [13:0] BURST_LEN = 14'd9000;
    localparam bit [13:0] LAST_LEN = 14'd64;
    localparam longint unsigned ALLOTMENT = (64'd256 * 64'(ARMAX)) >> 11;

    stim_flow_pool stim;
    bit [13:0]     flow;

    function new();
      super.new("scrub_cfg_starve");
    endfunction

    virtual function longint unsigned budget();
      return 1_400_000;
    endfunction

    task wait_flow_verdicts(int n);
      while (stim.verdicts < n) tick();
    endtask

    task look_up(output bit [31:0] status, output bit [31:0] ct, output bit [31:0] cprev);
      command(TB_OP_LOOKUP, stim.sig, C, 0, 0, 0, status);
      read_reg(TB_CMD_RES_CT, ct);
      read_reg(TB_CMD_RES_CPREV, cprev);
    endtask

    // 4 completing in the boundary cycle at the end of window w, 5 three cycles later
    task attack(longint unsigned w);
      longint unsigned b;
      int              id_low;
      int              id_high;
      bit              err_low;
      bit              err_high;
      bit       [31:0] data;
      wait_window(w);
      b = env.next_boundary();
      id_low = post_write_at(b, TB_SCRUB_CFG, 4);
      id_high = post_write_at(b + 3, TB_SCRUB_CFG, 5);
      apb_wait(id_low, err_low, data);
      apb_wait(id_high, err_high, data);
      check(!err_low && !err_high && env.apb_rsp[id_low].complete_cycle == b &&
                env.apb_rsp[id_high].complete_cycle == b + 3, $sformatf(
            "SCRUB_CFG writes around boundary %0d completed in %0d and %0d, pslverr %0b %0b", b,
            env.apb_rsp[id_low].complete_cycle, env.apb_rsp[id_high].complete_cycle, err_low,
            err_high));
    endtask

    virtual task body();
      brc_afd_stim_pool        background;
      bit               [31:0] status;
      bit               [31:0] ct;
      bit               [31:0] cprev;
      longint unsigned         b16;
      longint unsigned         full_from;
      longint unsigned         t0;

      if (TB_EPOCH_W != 6) begin
        fail("scrub_cfg_starve needs a build with EPOCH_W = 6");
        return;
      end
      background = new(seed);
      background.add_random_flows(400, 8'hf7);
      background.load = 20;
      stim = new(background, env.rng.next64(), C);
      set_stim(stim);

      wait_t0();
      write_expect(TB_SCRUB_CFG, 4);
      write_expect(cls_reg(int'(C), TB_CLS_ARMAX), 32'(ARMAX));
      start(14);
      command(TB_OP_INSTALL, stim.sig, C, 0, 1, 0, status);
      check(!status[2] && !status[3], $sformatf("install of P: status 0x%08h", status));
      flow = status[29:16];

      // the pass of epoch 16 at light load
      wait_window(15);
      b16 = env.next_boundary();
      poll_status(b16 - 40 + phase(), 4, 30, b16 + WINDOW / 2);
      check(!first_seen(4) && rise >= 0 && fall >= 0, $sformatf(
            "pass of epoch 16: SCRUB_ACTIVE rose in %0d and fell in %0d", rise, fall));

      // P sends its burst in the rest of window 16, counted from zero
      stim.send(BURST, BURST_LEN);
      wait_flow_verdicts(BURST);
      look_up(status, ct, cprev);
      check(!status[2] && status[3] && status[29:16] == flow && ct == BURST * BURST_LEN &&
                cprev == 0, $sformatf(
            "look up of P after its burst: status 0x%08h ct %0d cprev %0d, expected flow %0h ct %0d cprev 0",
            status, ct, cprev, flow, BURST * BURST_LEN));
      write_expect(TB_SCRUB_CFG, 5);
      check(window_index() == 16, $sformatf("burst of P ended in window %0d, not 16", window_index()));
      background.load = 100;
      full_from = env.tcycle;

      // the pass of epoch 32 takes P = 5 and is late from epoch 40
      attack(47);
      t0 = env.boundaries[39] + 1;
      check(forced_in(full_from, t0 + 3) == 0 && forced_in(t0 + 4, t0 + 4) == 1, $sformatf(
            "pass of epoch 32: %0d forced slots from %0d to %0d, forced in %0d: %0d", forced_in(
            full_from, t0 + 3), full_from, t0 + 3, t0 + 4, forced_in(t0 + 4, t0 + 4)));
      attack(79);

      // 64 windows after its burst P sends again and is rolled over from a record two or more
      // windows old
      wait_window(80);
      wait_cycles(100);
      read_expect(TB_AR_STATUS + 12'(4 * C), 32'(ARMAX));
      stim.send(1, LAST_LEN);
      wait_flow_verdicts(BURST + 1);
      check(stim.last_admit && !stim.last_shared && stim.last_flow == flow && stim.last_len == LAST_LEN,
            $sformatf("last descriptor of P, %0d bytes against %0d: admit %0b shared %0b flow %0h",
                      LAST_LEN, ALLOTMENT, stim.last_admit, stim.last_shared, stim.last_flow));
      look_up(status, ct, cprev);
      check(!status[2] && status[3] && status[29:16] == flow && ct == 32'(LAST_LEN) && cprev == 0,
            $sformatf("look up of P in window 80: status 0x%08h ct %0d cprev %0d, expected ct %0d cprev 0",
                      status, ct, cprev, LAST_LEN));
      check(window_index() == 80, $sformatf("last descriptor of P ended in window %0d, not 80",
                                            window_index()));
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    test_flush_end  t_end;
    test_flush_init t_init;
    test_scrub_poll t_scrub;
    test_scrub_replace t_replace;
    test_scrub_cfg     t_cfg;
    test_scrub_cfg_starve t_starve;
    case (name)
      "flush_end_idle": begin
        t_end = new(name, 0);
        return t_end;
      end
      "flush_end_saturated": begin
        t_end = new(name, 1);
        return t_end;
      end
      "flush_init": begin
        t_init = new();
        return t_init;
      end
      "scrub_poll_idle": begin
        t_scrub = new(name, 0);
        return t_scrub;
      end
      "scrub_poll_load": begin
        t_scrub = new(name, 60);
        return t_scrub;
      end
      "scrub_poll_saturated": begin
        t_scrub = new(name, 100);
        return t_scrub;
      end
      "scrub_replace": begin
        t_replace = new();
        return t_replace;
      end
      "scrub_cfg_write": begin
        t_cfg = new();
        return t_cfg;
      end
      "scrub_cfg_starve": begin
        t_starve = new();
        return t_starve;
      end
      default: return null;
    endcase
  endfunction
endpackage
