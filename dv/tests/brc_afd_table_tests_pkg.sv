/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package brc_afd_table_tests_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;

  localparam bit [13:0] LEN_MAX = 14'h3fff;
  localparam longint unsigned COUNT_SATURATED = 64'hfff_ffff;
  localparam longint unsigned WINDOW_14 = 64'd1 << 14;

  typedef struct {
    longint unsigned at;
    bit [63:0]       sig;
    bit [2:0]        cls;
    bit [13:0]       len;
  } table_desc_t;

  typedef struct {
    longint unsigned at;
    longint unsigned transfer;
    bit [63:0]       sig;
    bit [2:0]        cls;
    bit [13:0]       len;
    bit              admit;
    bit              shared;
    bit [13:0]       flow;
    bit [27:0]       r;
    bit [27:0]       c;
  } table_verdict_t;

  typedef struct {
    longint unsigned adm_pkt;
    longint unsigned adm_byte;
    longint unsigned drp_pkt;
    longint unsigned drp_byte;
  } table_snap_t;

  // port log since reset
  class table_log extends brc_afd_observer;
    brc_afd_env     env;
    table_desc_t    accepted   [$];
    bit             accepted_at[longint unsigned];
    table_verdict_t verdicts   [$];

    function new(brc_afd_env test_env);
      env = test_env;
    endfunction

    virtual function void on_cycle(longint unsigned cycle);
      table_desc_t d;
      if (cycle == 0) begin
        accepted.delete();
        accepted_at.delete();
        verdicts.delete();
      end
      if (!(env.ports.desc_valid && env.ports.desc_ready)) return;
      d.at  = cycle;
      d.sig = env.ports.desc_sig;
      d.cls = env.ports.desc_class;
      d.len = env.ports.desc_len;
      accepted.push_back(d);
      accepted_at[cycle] = 1;
    endfunction

    virtual function void on_verdict(afd_acc_t d, brc_afd_verdict_t v, bit admit);
      table_verdict_t e;
      e.at = d.cycle;
      e.transfer = env.tcycle;
      e.sig = d.sig;
      e.cls = d.cls;
      e.len = d.len;
      e.admit = admit;
      e.shared = env.ports.vrd_shared;
      e.flow = env.ports.vrd_flow;
      e.r = v.r;
      e.c = v.c;
      verdicts.push_back(e);
    endfunction
  endclass

  // rate record on window indices that neither wrap nor saturate
  class count_record;
    bit              exists;
    longint unsigned window;
    longint unsigned ct;
    longint unsigned cprev;

    function void add(longint unsigned w, longint unsigned n);
      if (!exists) begin
        exists = 1;
        ct = n;
        cprev = 0;
      end else if (w == window) begin
        ct += n;
      end else if (w == window + 1) begin
        cprev = ct;
        ct = n;
      end else begin
        cprev = 0;
        ct = n;
      end
      window = w;
    endfunction

    // zero-length rollover to window w
    function void report(longint unsigned w, output longint unsigned rct,
                         output longint unsigned rcprev);
      rct = 0;
      rcprev = 0;
      if (!exists) return;
      if (w == window) begin
        rct = ct;
        rcprev = cprev;
      end else if (w == window + 1) begin
        rcprev = ct;
      end
    endfunction
  endclass

  // placement mirror, age 0 for no aging
  class table_mirror;
    bit              valid [4096][4];
    bit              pinned[4096][4];
    bit              mark  [4096][4];
    bit              marks [8];
    bit              inserted;
    bit       [63:0] key   [4096][4];
    bit       [ 2:0] cls   [4096][4];
    longint unsigned last  [4096][4];
    longint unsigned now = 0;
    longint unsigned age = 0;

    function bit live(bit [11:0] set, int w);
      if (!valid[set][w]) return 0;
      if (pinned[set][w]) return 1;
      return mark[set][w] == marks[cls[set][w]] && (age == 0 || now - last[set][w] < age);
    endfunction

    function int hit(bit [11:0] set, bit [63:0] sig, bit [2:0] c);
      for (int w = 0; w < 4; w++) if (live(set, w) && key[set][w] == sig && cls[set][w] == c) return w;
      return -1;
    endfunction

    function int lowest_free(bit [11:0] set);
      for (int w = 0; w < 4; w++) if (!live(set, w)) return w;
      return -1;
    endfunction

    function void place(bit [11:0] set, int w, bit [63:0] sig, bit [2:0] c, bit pin);
      valid[set][w] = 1;
      pinned[set][w] = pin;
      key[set][w] = sig;
      cls[set][w] = c;
      mark[set][w] = marks[c];
      last[set][w] = now;
    endfunction

    function void marker(bit [2:0] c);
      marks[c] = !marks[c];
    endfunction

    // verdict way, -1 for shared
    function int descriptor(bit [11:0] set, bit [63:0] sig, bit [2:0] c);
      int w;
      inserted = 0;
      w = hit(set, sig, c);
      if (w >= 0) begin
        last[set][w] = now;
        return w;
      end
      w = lowest_free(set);
      if (w >= 0) place(set, w, sig, c, 0);
      inserted = w >= 0;
      return w;
    endfunction

    function void command(bit [2:0] op, bit [11:0] set, bit [63:0] sig, bit [2:0] c, bit pin,
                          bit [13:0] index, output bit fail, output bit was_hit,
                          output bit [13:0] flow);
      int w;
      fail = 0;
      flow = 0;
      if (op == TB_OP_READ) begin
        was_hit = live(index[11:0], int'(index[13:12]));
        flow = index;
        return;
      end
      w = hit(set, sig, c);
      was_hit = w >= 0;
      case (op)
        TB_OP_INSTALL: begin
          if (w >= 0) begin
            if (pin) begin
              pinned[set][w] = 1;
              mark[set][w] = marks[c];
            end
          end else begin
            w = lowest_free(set);
            if (w < 0) for (int i = 3; i >= 0; i--) if (!pinned[set][i]) w = i;
            if (w >= 0) place(set, w, sig, c, pin);
          end
        end
        TB_OP_UNPIN: begin
          if (w >= 0 && pinned[set][w]) begin
            pinned[set][w] = 0;
            mark[set][w] = marks[c];
            last[set][w] = now;
          end
        end
        TB_OP_DELETE: if (w >= 0) valid[set][w] = 0;
        default: ;
      endcase
      if (w < 0) fail = 1;
      else flow = {2'(w), set};
    endfunction
  endclass

  // timed items, window plan, pool
  class stim_table extends brc_afd_stim;
    brc_afd_env         env;
    table_desc_t        timed          [$];
    bit          [63:0] sigs           [$];
    bit          [ 2:0] classes        [$];
    bit                 pool_on             = 0;
    int unsigned        load                = 100;
    int unsigned        edge_percent        = 0;
    longint unsigned    quiet_lead          = 40;
    brc_afd_rng         rng;

    // window plan at maximum length
    bit          [63:0] plan_sig[int]  [$];
    bit          [ 2:0] plan_cls[int]  [$];
    int                 plan_window         = -1;
    int unsigned        plan_position;

    function new(brc_afd_env test_env, longint unsigned seed);
      env = test_env;
      rng = new(seed);
    endfunction

    function void at(longint unsigned t, bit [63:0] sig, bit [2:0] cls, bit [13:0] len);
      timed.push_back('{t, sig, cls, len});
    endfunction

    function void add_flow(bit [63:0] sig, bit [2:0] cls);
      sigs.push_back(sig);
      classes.push_back(cls);
    endfunction

    function void plan(int window, bit [63:0] sig, bit [2:0] cls);
      plan_sig[window].push_back(sig);
      plan_cls[window].push_back(cls);
    endfunction

    function bit [13:0] pick_len();
      if (edge_percent != 0 && rng.chance(edge_percent)) begin
        case (rng.below(3))
          0: return 14'd0;
          1: return 14'd1;
          default: return LEN_MAX;
        endcase
      end
      return 14'(rng.range(64, 1500));
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      int window;
      sig = '0;
      cls = '0;
      len = '0;
      if (env.in_reset) return 0;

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

      // the window of the planned cycle is the number of boundaries seen so far
      window = int'(env.boundaries.size());
      if (plan_sig.exists(window)) begin
        if (window != plan_window) begin
          plan_window   = window;
          plan_position = 0;
        end
        sig = plan_sig[window][plan_position];
        cls = plan_cls[window][plan_position];
        len = LEN_MAX;
        plan_position = (plan_position + 1) % plan_sig[window].size();
        return 1;
      end

      if (!pool_on || sigs.size() == 0 || (load < 100 && !rng.chance(load))) return 0;
      begin
        int unsigned i;
        i = rng.below(sigs.size());
        sig = sigs[i];
        cls = classes[i];
      end
      len = pick_len();
      return 1;
    endfunction
  endclass

  virtual class table_test extends brc_afd_test;
    table_log log;

    function new(string test_name);
      super.new(test_name);
    endfunction

    function void attach_log();
      log = new(env);
      env.observer = log;
    endfunction

    // port log and table stimulus, with a pool of random flows of every class when flows is not 0
    function stim_table new_stim(int unsigned edge_percent = 0, int flows = 0);
      stim_table s;
      attach_log();
      s = new(env, seed);
      for (int i = 0; i < flows; i++) s.add_flow(env.rng.next64(), 3'(env.rng.below(8)));
      s.edge_percent = edge_percent;
      s.pool_on = flows != 0;
      set_stim(s);
      return s;
    endfunction

    function longint unsigned window_at(longint unsigned t);
      longint unsigned n;
      foreach (env.boundaries[i]) if (env.boundaries[i] < t) n++;
      return n;
    endfunction

    // a waiting command or marker starts in the first cycle from w on without an acceptance
    function longint first_idle_from(longint unsigned w);
      for (longint unsigned t = w; t <= env.tcycle; t++) if (!log.accepted_at.exists(t)) return longint'(t);
      return -1;
    endfunction

    // counts of one key from cycle from to last
    function count_record counts_of(bit [63:0] sig, bit [2:0] cls, longint unsigned from,
                                    longint unsigned last);
      count_record rec;
      rec = new();
      foreach (log.accepted[i]) begin
        if (log.accepted[i].at > last) break;
        if (log.accepted[i].at >= from && log.accepted[i].sig == sig && log.accepted[i].cls == cls)
          rec.add(window_at(log.accepted[i].at), 64'(log.accepted[i].len));
      end
      return rec;
    endfunction

    // ct and cprev that a command started in s reports for a key, from the lengths accepted since from
    function void expected_counts(bit [63:0] sig, bit [2:0] cls, longint unsigned from,
                                  longint unsigned s, output longint unsigned ct,
                                  output longint unsigned cprev);
      count_record rec;
      rec = counts_of(sig, cls, from, s - 1);
      rec.report(window_at(s), ct, cprev);
    endfunction

    function void verdicts_in(bit [63:0] sig, bit [2:0] cls, longint unsigned from,
                              longint unsigned to, ref table_verdict_t found[$]);
      found.delete();
      foreach (log.verdicts[i])
      if (log.verdicts[i].sig == sig && log.verdicts[i].cls == cls && log.verdicts[i].at >= from &&
          log.verdicts[i].at <= to)
        found.push_back(log.verdicts[i]);
    endfunction

    function void expect_in_way(table_verdict_t found[$], int way, bit [11:0] set, string what);
      foreach (found[i])
      check(!found[i].shared && found[i].flow == {2'(way), set}, $sformatf(
            "%s: descriptor in %0d charged to shared %0b flow %0h, expected way %0d", what,
            found[i].at, found[i].shared, found[i].flow, way));
    endfunction

    // w is the CMD_CTRL completion cycle
    task issue(bit [2:0] op, bit [63:0] sig, bit [2:0] cls, bit [3:0] profile, bit pin,
               bit [13:0] index, output bit [31:0] status, output longint unsigned w);
      int        id;
      bit        err;
      bit [31:0] data;
      command_args(sig, cls, profile, pin, index);
      id = env.apb_post(1, TB_CMD_CTRL, {29'b0, op});
      apb_wait(id, err, data);
      if (err) fail($sformatf("CMD_CTRL write of op %0d refused", op));
      w = env.apb_rsp[id].complete_cycle;
      wait_command(status);
    endtask

    // look up of a key, and the cycle s in which it started
    task look_up(bit [63:0] sig, bit [2:0] cls, output bit [31:0] status, output longint s);
      longint unsigned w;
      issue(TB_OP_LOOKUP, sig, cls, 0, 0, 0, status, w);
      s = first_idle_from(w);
    endtask

    task read_result(output bit [31:0] flags, output bit [31:0] ct, output bit [31:0] cprev);
      read_reg(TB_CMD_RES_FLAGS, flags);
      read_reg(TB_CMD_RES_CT, ct);
      read_reg(TB_CMD_RES_CPREV, cprev);
    endtask

    // snapshot counter n of the given width, low word first
    task read_counter(int n, int width, output longint unsigned value);
      bit [31:0] lo;
      bit [31:0] hi;
      read_reg(TB_SNAP_BASE + 12'(8 * n), lo);
      read_reg(TB_SNAP_BASE + 12'(8 * n + 4), hi);
      value = {hi, lo} & ((64'd1 << width) - 1);
    endtask

    task snapshot(bit [2:0] cls, output longint unsigned w, output table_snap_t snap);
      int        id;
      bit        err;
      bit [31:0] data;
      id = env.apb_post(1, TB_SNAP_CTRL, 32'(cls));
      apb_wait(id, err, data);
      if (err) fail("SNAP_CTRL write refused");
      w = env.apb_rsp[id].complete_cycle;
      read_counter(0, 40, snap.adm_pkt);
      read_counter(1, 48, snap.adm_byte);
      read_counter(2, 40, snap.drp_pkt);
      read_counter(3, 48, snap.drp_byte);
    endtask

    function void accepted_totals(bit [2:0] cls, longint unsigned last, output longint unsigned pkts,
                                  output longint unsigned bytes);
      pkts  = 0;
      bytes = 0;
      foreach (log.accepted[i]) begin
        if (log.accepted[i].at > last) break;
        if (log.accepted[i].cls == cls) begin
          pkts++;
          bytes += 64'(log.accepted[i].len);
        end
      end
    endfunction

    // snapshot against port verdicts
    function void check_snapshot(bit [2:0] cls, longint unsigned w, table_snap_t snap, string what);
      table_snap_t     expect_snap;
      longint unsigned pkts;
      longint unsigned bytes;
      longint unsigned seen;
      expect_snap.adm_pkt = 0;
      expect_snap.adm_byte = 0;
      expect_snap.drp_pkt = 0;
      expect_snap.drp_byte = 0;
      foreach (log.verdicts[i]) begin
        if (log.verdicts[i].at + TB_LATENCY > w) break;
        if (log.verdicts[i].cls != cls) continue;
        seen++;
        if (log.verdicts[i].admit) begin
          expect_snap.adm_pkt++;
          expect_snap.adm_byte += 64'(log.verdicts[i].len);
        end else begin
          expect_snap.drp_pkt++;
          expect_snap.drp_byte += 64'(log.verdicts[i].len);
        end
      end
      accepted_totals(cls, w - TB_LATENCY, pkts, bytes);
      check(seen == pkts, $sformatf("%s: %0d of %0d descriptors have verdicts", what, seen, pkts));
      check(snap.adm_pkt == expect_snap.adm_pkt && snap.adm_byte == expect_snap.adm_byte &&
            snap.drp_pkt == expect_snap.drp_pkt && snap.drp_byte == expect_snap.drp_byte, $sformatf(
            "%s: snapshot of class %0d in %0d is %0d/%0d admitted, %0d/%0d dropped, expected %0d/%0d and %0d/%0d",
            what, cls, w, snap.adm_pkt, snap.adm_byte, snap.drp_pkt, snap.drp_byte,
            expect_snap.adm_pkt, expect_snap.adm_byte, expect_snap.drp_pkt, expect_snap.drp_byte));
    endfunction
  endclass

  // maximum lengths at T_w = 2^14
  class test_ct_max_length extends table_test;
    function new();
      super.new("ct_max_length");
    endfunction

    virtual function longint unsigned budget();
      return 200_000;
    endfunction

    // look up whose counts match the lengths sent, with cprev a full window of maximum lengths
    task lookup_full_window(bit [63:0] sig, string what);
      bit              [31:0] status;
      bit              [31:0] flags;
      bit              [31:0] ct;
      bit              [31:0] cprev;
      longint                 s;
      longint unsigned        exp_ct;
      longint unsigned        exp_cprev;
      look_up(sig, 3'd0, status, s);
      read_result(flags, ct, cprev);
      check(!status[2] && status[3] && s >= 0, $sformatf("%s: look up status 0x%08h", what, status));
      expected_counts(sig, 3'd0, 0, 64'(s), exp_ct, exp_cprev);
      check(64'(ct) == exp_ct && 64'(cprev) == exp_cprev, $sformatf(
            "%s: ct %0d cprev %0d, expected %0d and %0d from the lengths sent", what, ct, cprev, exp_ct,
            exp_cprev));
      check(64'(cprev) == WINDOW_14 * 64'(LEN_MAX), $sformatf(
            "%s: cprev %0d, expected a full window of maximum lengths", what, cprev));
    endtask

    virtual task body();
      stim_table              stim;
      bit              [63:0] set_sigs [$];
      bit              [63:0] solo;
      bit              [11:0] set;
      bit              [31:0] status;
      longint unsigned        per_window[int];
      longint unsigned        peak_solo;
      longint unsigned        peak_shared;
      longint unsigned        full;
      count_record            solo_rec;
      count_record            shared_rec;
      longint unsigned        window;
      int                     next_b;
      int                     solo_flow;
      int                     bad;

      stim = new_stim();
      set = 12'(env.rng.below(4096));
      sigs_in_set(TB_KEY_RESET, set, 7, set_sigs);
      do solo = env.rng.next64(); while (set_of(TB_KEY_RESET, solo) == set);

      // one flow, shared entry, both
      for (int i = 1; i <= 3; i++) stim.plan(i, solo, 3'd0);
      for (int h = 4; h < 7; h++) stim.plan(4, set_sigs[h], 3'd1);
      stim.plan(5, solo, 3'd0);
      for (int h = 4; h < 7; h++) stim.plan(5, set_sigs[h], 3'd1);
      stim.plan(6, solo, 3'd0);

      start(14);
      for (int i = 0; i < 4; i++) begin
        command(TB_OP_INSTALL, set_sigs[i], 3'd1, 0, 1, 0, status);
        check(!status[2], "pinned install failed");
      end
      check(window_index() == 0, "setup ran past the first window");

      wait_window(3);
      wait_cycles(8000);
      lookup_full_window(solo, "look up in window 3");
      wait_window(7);
      wait_cycles(100);
      lookup_full_window(solo, "look up in window 7");
      check(env.win_k == 14, "windows are not 2^14 cycles");
      check(env.n_forced == 1, $sformatf("%0d forced slots, expected the one of the first look up",
                                         env.n_forced));

      // counts against the lengths sent
      solo_rec = new();
      shared_rec = new();
      shared_rec.add(0, 0);
      next_b = 0;
      window = 0;
      solo_flow = -1;
      bad = 0;
      foreach (log.verdicts[i]) begin
        table_verdict_t v;
        count_record    rec;
        v = log.verdicts[i];
        while (next_b < env.boundaries.size() && env.boundaries[next_b] < v.at) begin
          next_b++;
          window++;
        end
        if (!per_window.exists(int'(window))) per_window[int'(window)] = 0;
        per_window[int'(window)]++;
        if (v.cls == 3'd0) begin
          if (solo_flow < 0) solo_flow = int'(v.flow);
          if (v.shared || int'(v.flow) != solo_flow) bad++;
          rec = solo_rec;
        end else begin
          if (!v.shared || v.flow != 14'd1) bad++;
          rec = shared_rec;
        end
        rec.add(window, 64'(v.len));
        if (64'(v.c) != rec.ct || 64'(v.r) != rec.cprev || rec.ct >= COUNT_SATURATED) begin
          if (bad < 5)
            fail($sformatf(
                 "descriptor of class %0d accepted in %0d (window %0d): c %0d r %0d, lengths sent give %0d and %0d",
                 v.cls, v.at, window, v.c, v.r, rec.ct, rec.cprev));
          bad++;
        end
        if (v.cls == 3'd0 && rec.ct > peak_solo) peak_solo = rec.ct;
        if (v.cls == 3'd1 && rec.ct > peak_shared) peak_shared = rec.ct;
      end
      check(bad == 0, $sformatf("%0d verdicts off their flow or count", bad));

      // a full window of maximum lengths is 2^14 - 1 bytes short of saturation
      full = WINDOW_14 * 64'(LEN_MAX);
      check(peak_solo == full && peak_shared == full, $sformatf(
            "peak counts %0d and %0d, expected %0d", peak_solo, peak_shared, full));
      for (int i = 1; i <= 6; i++)
      check(per_window.exists(i) && per_window[i] == WINDOW_14 - ((i == 3) ? 1 : 0), $sformatf(
            "window %0d: %0d descriptors, expected one in every cycle", i, per_window[i]));
    endtask
  endclass

  // more flows than ways
  class test_table_overload extends table_test;
    typedef struct {
      longint unsigned w;
      bit [2:0]        op;
      bit [63:0]       sig;
      bit [2:0]        cls;
      bit              pin;
      bit [13:0]       index;
      bit [31:0]       status;
      longint unsigned start;
    } command_record_t;

    bit              [63:0] flows     [$];
    bit              [ 2:0] flow_cls  [$];
    bit              [11:0] set_of_sig[bit [63:0]];
    command_record_t        commands  [$];

    function new();
      super.new("table_overload");
    endfunction

    virtual function longint unsigned budget();
      return 220_000;
    endfunction

    function bit [63:0] new_key(bit [11:0] set);
      bit [63:0] sig;
      do sig = sig_for_set(TB_KEY_RESET, set, 32'(env.rng.next64()), 20'(env.rng.next64()));
      while (set_of_sig.exists(sig));
      set_of_sig[sig] = set;
      return sig;
    endfunction

    task run_command(bit [2:0] op, bit [63:0] sig, bit [2:0] cls, bit pin, bit [13:0] index = 0);
      command_record_t c;
      issue(op, sig, cls, 4'(env.rng.below(16)), pin, index, c.status, c.w);
      c.op = op;
      c.sig = sig;
      c.cls = cls;
      c.pin = pin;
      c.index = index;
      commands.push_back(c);
      wait_cycles(64'(env.rng.range(20, 200)));
    endtask

    virtual task body();
      brc_afd_stim_list        list;
      table_mirror             mirror;
      bit               [11:0] cmd_sets [4];
      bit               [63:0] pinned   [5];
      bit               [63:0] evictor;
      bit               [63:0] focus    [$];
      bit               [ 2:0] focus_cls[$];
      int unsigned             n_flows;
      int unsigned             shared_pass[3];
      int unsigned             c;
      int                      bad;
      longint                  s;
      int unsigned             age;
      longint unsigned         first;
      longint unsigned         flush_w;
      longint                  marker_at;
      int unsigned             flushed_inserts;
      int                      id;
      bit                      err;
      bit               [31:0] data;

      // with +AGE the windows are 2^14 cycles, so that flows not seen for AGE windows go stale
      // between their visits
      if (!$value$plusargs("AGE=%d", age)) age = 0;
      attach_log();
      list = new();
      set_stim(list);
      if (age != 0) begin
        wait_t0();
        write_expect(TB_AGE_LIMIT, age);
        start(14);
        wait_window(1);
      end else begin
        start();
      end

      for (int n = 0; n < 4096; n++)
      for (int j = 0; j < 6; j++) begin
        flows.push_back(new_key(12'(n)));
        flow_cls.push_back(3'(env.rng.below(8)));
      end
      n_flows = flows.size();
      for (int i = 0; i < 64; i++) begin
        int unsigned k;
        k = env.rng.below(n_flows);
        if (set_of(TB_KEY_RESET, flows[k]) != set_of_sig[flows[k]])
          fail("signature construction disagrees with the hash");
      end

      // set by set, then sets in turn
      for (int n = 0; n < 4096; n++)
      for (int j = 0; j < 6; j++) list.add(flows[6*n+j], flow_cls[6*n+j], 14'(env.rng.range(64, 1500)));
      for (int j = 0; j < 6; j++)
      for (int n = 0; n < 4096; n++) list.add(flows[6*n+j], flow_cls[6*n+j], 14'(env.rng.range(64, 1500)));

      // half of pass 3 in the command sets
      foreach (cmd_sets[i]) begin
        bit taken;
        do begin
          cmd_sets[i] = 12'(env.rng.below(4096));
          taken = 0;
          for (int j = 0; j < i; j++) if (cmd_sets[j] == cmd_sets[i]) taken = 1;
        end while (taken);
      end
      for (int i = 0; i < 5; i++) pinned[i] = new_key(cmd_sets[1]);
      evictor = new_key(cmd_sets[0]);
      foreach (cmd_sets[i])
      for (int j = 0; j < 6; j++) begin
        focus.push_back(flows[6*cmd_sets[i]+j]);
        focus_cls.push_back(flow_cls[6*cmd_sets[i]+j]);
      end
      foreach (pinned[i]) begin
        focus.push_back(pinned[i]);
        focus_cls.push_back(3'd6);
      end
      focus.push_back(evictor);
      focus_cls.push_back(3'd2);
      for (int i = 0; i < 30_000; i++) begin
        int unsigned k;
        if (env.rng.chance(50)) begin
          k = env.rng.below(focus.size());
          list.add(focus[k], focus_cls[k], 14'(env.rng.range(64, 1500)));
        end else begin
          k = env.rng.below(n_flows);
          list.add(flows[k], flow_cls[k], 14'(env.rng.range(64, 1500)));
        end
      end

      first = env.tcycle;
      wait_until(first + 2 * n_flows + 200);
      run_command(TB_OP_INSTALL, evictor, 3'd2, 0);
      for (int i = 0; i < 4; i++) run_command(TB_OP_INSTALL, pinned[i], 3'd6, 1);
      run_command(TB_OP_INSTALL, pinned[4], 3'd6, 1);
      run_command(TB_OP_UNPIN, pinned[1], 3'd6, 0);
      run_command(TB_OP_INSTALL, pinned[4], 3'd6, 0);
      run_command(TB_OP_LOOKUP, pinned[0], 3'd6, 0);
      run_command(TB_OP_DELETE, pinned[4], 3'd6, 0);
      run_command(TB_OP_READ, 0, 3'd0, 0, {2'd2, cmd_sets[1]});
      run_command(TB_OP_READ, 0, 3'd0, 0, {2'd1, cmd_sets[1]});
      run_command(TB_OP_DELETE, flows[6*cmd_sets[2]], flow_cls[6*cmd_sets[2]], 0);
      run_command(TB_OP_SETPROF, flows[6*cmd_sets[3]+5], flow_cls[6*cmd_sets[3]+5], 0);
      run_command(TB_OP_SETPROF, flows[6*cmd_sets[3]+1], flow_cls[6*cmd_sets[3]+1], 0);
      run_command(TB_OP_LOOKUP, flows[6*cmd_sets[2]+4], flow_cls[6*cmd_sets[2]+4], 0);
      run_command(TB_OP_LOOKUP, flows[6*cmd_sets[0]], flow_cls[6*cmd_sets[0]], 0);
      run_command(TB_OP_UNPIN, pinned[2], 3'd6, 0);
      run_command(TB_OP_INSTALL, flows[6*cmd_sets[1]+3], flow_cls[6*cmd_sets[1]+3], 1);

      // class 6 flushed under the rest of pass 3; its unpinned ways are free from the marker on
      id = env.apb_post(1, TB_FLUSH, 6);
      apb_wait(id, err, data);
      check(!err, "FLUSH refused");
      flush_w = env.apb_rsp[id].complete_cycle;
      while (!list.empty()) tick();
      wait_cycles(TB_LATENCY + 10);

      // forced slots of the commands
      foreach (commands[i]) begin
        s = first_idle_from(commands[i].w);
        commands[i].start = 64'(s);
        check(s == longint'(commands[i].w + TB_SLOT_WAIT), $sformatf(
              "command %0d written in %0d started in %0d", i, commands[i].w, s));
      end
      check(forced_in(first, flush_w) == commands.size(), $sformatf(
            "%0d forced slots for %0d commands", forced_in(first, flush_w), commands.size()));
      marker_at = first_idle_from(flush_w);
      check(marker_at == longint'(flush_w + TB_SLOT_WAIT), $sformatf(
            "flush marker written in %0d started in %0d", flush_w, marker_at));
      check(log.verdicts.size() == 2 * n_flows + 30_000, "not every descriptor has its verdict");

      // placement replay
      mirror = new();
      mirror.age = 64'(age);
      c = 0;
      bad = 0;
      foreach (log.verdicts[i]) begin
        table_verdict_t v;
        int             way;
        bit             expect_shared;
        bit      [13:0] expect_flow;
        v = log.verdicts[i];
        while (c < commands.size() && commands[c].start < v.at) begin
          command_record_t k;
          bit              fail_bit;
          bit              hit_bit;
          bit       [13:0] flow;
          bit       [11:0] set;
          k = commands[c];
          set = (k.op == TB_OP_READ) ? k.index[11:0] : set_of_sig[k.sig];
          mirror.now = window_at(k.start);
          mirror.command(k.op, set, k.sig, k.cls, k.pin, k.index, fail_bit, hit_bit, flow);
          if (k.status[2] != fail_bit || k.status[3] != hit_bit || (!fail_bit && k.status[29:16] != flow))
            fail($sformatf(
                 "command %0d (op %0d set %0d): status 0x%08h, expected fail %0b hit %0b flow %0h",
                 c, k.op, set, k.status, fail_bit, hit_bit, flow));
          c++;
        end
        if (marker_at >= 0 && marker_at < longint'(v.at)) begin
          mirror.marker(3'd6);
          marker_at = -1;
        end
        mirror.now = window_at(v.at);
        way = mirror.descriptor(set_of_sig[v.sig], v.sig, v.cls);
        if (marker_at < 0 && mirror.inserted && v.cls == 3'd6) flushed_inserts++;
        expect_shared = way < 0;
        expect_flow = (way < 0) ? 14'(v.cls) : {2'(way), set_of_sig[v.sig]};
        if (v.shared != expect_shared || v.flow != expect_flow) begin
          if (bad < 5)
            fail($sformatf(
                 "descriptor accepted in %0d: shared %0b flow %0h, the placement rules give shared %0b flow %0h",
                 v.at, v.shared, v.flow, expect_shared, expect_flow));
          bad++;
        end
        if (i < 2 * n_flows && v.shared) shared_pass[i/n_flows]++;
      end
      check(c == commands.size() && marker_at < 0, "commands or the marker left over after the last verdict");
      check(flushed_inserts != 0, "no flow of the flushed class inserted again after the marker");
      check(bad == 0, $sformatf("%0d verdicts against the placement rules", bad));
      check(shared_pass[0] == 2 * 4096 && (age != 0 || shared_pass[1] == 2 * 4096), $sformatf(
            "shared verdicts %0d and %0d in the first two passes, expected two per set",
            shared_pass[0], shared_pass[1]));
      if (age != 0)
        check(shared_pass[1] < 2 * 4096 && window_index() >= 5, $sformatf(
              "no flow went stale: %0d shared verdicts in the second pass by window %0d",
              shared_pass[1], window_index()));
      check(commands[5].status[2] && !commands[6].status[2] && (age != 0 || commands[14].status[3]),
            "the all-pinned set, its unpin or the set profile of a live flow did not take the expected path");
    endtask
  endclass

  // commands on a flow in every stage
  class test_cmd_in_flight extends table_test;
    localparam bit [2:0] CLS = 3'd4;
    localparam bit [3:0] PROF_OPEN = 4'd1;
    localparam bit [3:0] PROF_SHUT = 4'd5;

    stim_table             stim;
    bit             [11:0] set;
    bit             [63:0] ways [$];
    table_verdict_t        earlier[$];
    table_verdict_t        later  [$];

    function new();
      super.new("cmd_in_flight");
    endfunction

    virtual function longint unsigned budget();
      return 110_000;
    endfunction

    // the flow in s-12 to s+12 except s; the command completes in s-4 and waits for the gap
    task route(bit [2:0] op, bit [63:0] target, bit [63:0] cmd_sig, bit [3:0] profile, bit pin,
               bit [13:0] index, bit [13:0] lead_len[$], output longint unsigned s,
               output bit [31:0] status, input string what, input longint unsigned gap = 0);
      bit err;
      s = (gap != 0) ? gap : env.tcycle + 120;
      for (int i = 12; i >= 1; i--) stim.at(s - 64'(i), target, CLS, stim.pick_len());
      for (int i = 1; i <= 12; i++)
      stim.at(s + 64'(i), target, CLS, (i <= lead_len.size()) ? lead_len[i-1] : stim.pick_len());
      command_args(cmd_sig, CLS, profile, pin, index);
      write_at(s - 4, TB_CMD_CTRL, {29'b0, op}, err);
      check(!err, $sformatf("%s: CMD_CTRL refused", what));
      wait_command(status);
      wait_until(s + 12 + TB_LATENCY + 2);
      for (longint unsigned t = s - 12; t <= s + 12; t++)
      check(log.accepted_at.exists(t) == (t != s), $sformatf(
            "%s: acceptance in %0d is %0b", what, t, log.accepted_at.exists(t)));
      check(first_idle_from(s - 4) == longint'(s), $sformatf("%s: command not started in %0d", what, s));
      verdicts_in(target, CLS, s - 12, s - 1, earlier);
      verdicts_in(target, CLS, s + 1, s + 12, later);
      check(earlier.size() == 12 && later.size() == 12, $sformatf("%s: verdicts missing", what));
    endtask

    // a weight of zero drops every descriptor whose counts are not both zero
    function void expect_shut(table_verdict_t found[$], bit [63:0] sig, longint unsigned from,
                              string what);
      foreach (found[i]) begin
        count_record rec;
        bit          counted;
        rec = counts_of(sig, CLS, from, found[i].at);
        counted = rec.ct != 0 || rec.cprev != 0;
        check(found[i].admit == !counted, $sformatf(
              "%s: descriptor in %0d of length %0d with counts %0d and %0d at weight zero: admit %0b",
              what, found[i].at, found[i].len, rec.ct, rec.cprev, found[i].admit));
      end
    endfunction

    function void expect_open(table_verdict_t found[$], string what);
      foreach (found[i])
      check(found[i].admit, $sformatf("%s: descriptor in %0d dropped within its allotment", what,
                                      found[i].at));
    endfunction

    // reported counts against the log
    task expect_counts(bit [63:0] sig, longint unsigned from, longint unsigned s, string what);
      bit              [31:0] flags;
      bit              [31:0] ct;
      bit              [31:0] cprev;
      longint unsigned        exp_ct;
      longint unsigned        exp_cprev;
      read_result(flags, ct, cprev);
      expected_counts(sig, CLS, from, s, exp_ct, exp_cprev);
      check(64'(ct) == exp_ct && 64'(cprev) == exp_cprev, $sformatf(
            "%s: ct %0d cprev %0d, expected %0d and %0d", what, ct, cprev, exp_ct, exp_cprev));
    endtask

    virtual task body();
      bit              [31:0] status;
      bit              [31:0] flags;
      bit              [31:0] data;
      bit              [63:0] evictor;
      bit              [63:0] newcomer;
      bit              [11:0] other_set;
      bit              [63:0] other[$];
      bit              [13:0] none[$];
      bit              [13:0] zeros[$];
      longint unsigned        s;
      longint unsigned        w;
      longint unsigned        reinserted;

      stim = new_stim(60);
      set = 12'(env.rng.below(4096));
      do other_set = 12'(env.rng.below(4096)); while (other_set == set);
      sigs_in_set(TB_KEY_RESET, set, 5, ways);
      sigs_in_set(TB_KEY_RESET, other_set, 1, other);
      evictor = ways[4];
      newcomer = other[0];

      // profile 5 of weight zero is the default and shared profile of class 4, and the queue of
      // class 4 reads empty, so that AR stays at ARMAX and profile 1 of weight 4 admits these flows
      // at T_w = 2^14
      wait_t0();
      write_expect(TB_WIN_CFG, 14);
      write_expect(prof_reg(int'(PROF_OPEN), 0), 32'h0000_0400);
      write_expect(prof_reg(int'(PROF_SHUT), 0), 0);
      write_expect(cls_reg(int'(CLS), TB_CLS_CTRL), 32'h0055_0644);
      write_expect(TB_COMMIT, 1);
      env.q_force[CLS] = 1;
      env.q_force_value[CLS] = 0;
      wait_init_done();
      for (int way = 0; way < 4; way++) begin
        command(TB_OP_INSTALL, ways[way], CLS, PROF_OPEN, 0, 0, status);
        check(status[29:16] == {2'(way), set}, "setup install not in its way");
      end
      wait_window(1);
      check(env.gen == 1, "commit not carried out");
      wait_cycles(50);

      route(TB_OP_LOOKUP, ways[2], ways[2], 0, 0, 0, none, s, status, "look up");
      check(!status[2] && status[3] && status[29:16] == {2'd2, set}, $sformatf("look up: status 0x%08h", status));
      expect_counts(ways[2], 0, s, "look up");
      expect_open(earlier, "look up");
      expect_open(later, "look up");
      expect_in_way(later, 2, set, "look up");

      route(TB_OP_READ, ways[2], 0, 0, 0, {2'd2, set}, none, s, status, "read");
      check(!status[2] && status[3] && status[29:16] == {2'd2, set}, $sformatf("read: status 0x%08h", status));
      expect_counts(ways[2], 0, s, "read");
      expect_open(later, "read");

      route(TB_OP_SETPROF, ways[2], ways[2], PROF_SHUT, 0, 0, none, s, status, "set profile");
      check(!status[2] && status[3], $sformatf("set profile: status 0x%08h", status));
      expect_open(earlier, "set profile");
      expect_shut(later, ways[2], 0, "set profile");
      expect_in_way(later, 2, set, "set profile");

      route(TB_OP_INSTALL, ways[2], ways[2], PROF_OPEN, 1, 0, none, s, status, "pinning install");
      read_result(flags, data, data);
      check(!status[2] && status[3] && flags[1] && flags[11:8] == PROF_OPEN, $sformatf(
            "pinning install: status 0x%08h flags 0x%08h", status, flags));
      expect_shut(earlier, ways[2], 0, "pinning install");
      expect_open(later, "pinning install");
      expect_in_way(later, 2, set, "pinning install");

      route(TB_OP_UNPIN, ways[2], ways[2], 0, 0, 0, none, s, status, "unpin");
      check(!status[2] && status[3], $sformatf("unpin: status 0x%08h", status));
      expect_counts(ways[2], 0, s, "unpin");
      read_reg(TB_CMD_RES_FLAGS, flags);
      check(!flags[1] && flags[0] && flags[3], $sformatf("unpin: flags 0x%08h", flags));
      expect_open(earlier, "unpin");
      expect_open(later, "unpin");

      // the descriptor after the gap inserts the flow again, with the default profile of weight zero
      zeros = '{14'd0, 14'd0, 14'd1};
      route(TB_OP_DELETE, ways[2], ways[2], 0, 0, 0, zeros, s, status, "delete");
      read_reg(TB_CMD_RES_FLAGS, flags);
      check(!status[2] && status[3] && !flags[0], $sformatf("delete: status 0x%08h flags 0x%08h",
                                                             status, flags));
      expect_open(earlier, "delete");
      expect_in_way(later, 2, set, "delete");
      reinserted = s + 1;
      expect_shut(later, ways[2], reinserted, "delete");
      check(later[0].admit && later[1].admit && !later[2].admit,
            "delete: the zero-length descriptors of the new entry not admitted, or the next one not dropped");
      issue(TB_OP_LOOKUP, ways[2], CLS, 0, 0, 0, status, w);
      expect_counts(ways[2], reinserted, 64'(first_idle_from(w)), "look up after the delete");

      // eviction in flight
      zeros = '{14'd0, 14'd7};
      route(TB_OP_INSTALL, ways[0], evictor, PROF_OPEN, 0, 0, zeros, s, status, "evicting install");
      check(!status[2] && !status[3] && status[29:16] == {2'd0, set}, $sformatf(
            "evicting install: status 0x%08h", status));
      expect_open(earlier, "evicting install");
      expect_in_way(earlier, 0, set, "evicting install");
      foreach (later[i])
      check(later[i].shared && later[i].flow == 14'(CLS), "evicted flow not charged to its shared entry");
      expect_shut(later, ways[0], s + 1, "evicting install");
      check(later[0].admit && !later[1].admit, "evicting install: first shared verdicts wrong");
      command(TB_OP_LOOKUP, ways[0], CLS, 0, 0, 0, status);
      check(status[2], "evicted flow still found");

      // install hits a flow inserted in flight
      route(TB_OP_INSTALL, newcomer, newcomer, PROF_OPEN, 1, 0, none, s, status, "install of a new flow");
      check(!status[2] && status[3] && status[29:16] == {2'd0, other_set}, $sformatf(
            "install of a new flow: status 0x%08h", status));
      expect_shut(earlier, newcomer, 0, "install of a new flow");
      expect_open(later, "install of a new flow");
      foreach (later[i])
      check(!later[i].shared && later[i].flow == {2'd0, other_set}, "new flow left its way");
      issue(TB_OP_LOOKUP, newcomer, CLS, 0, 0, 0, status, w);
      expect_counts(newcomer, 0, 64'(first_idle_from(w)), "look up of the new flow");

      // look up after a boundary
      w = env.next_boundary();
      wait_until(w - 200);
      route(TB_OP_LOOKUP, ways[1], ways[1], 0, 0, 0, none, s, status, "look up after a boundary", w + 1);
      check(window_at(s) == window_at(s - 1) + 1, "look up not in the first cycle of a window");
      check(!status[2] && status[3] && status[29:16] == {2'd1, set}, $sformatf(
            "look up after a boundary: status 0x%08h", status));
      expect_counts(ways[1], 0, s, "look up after a boundary");
      expect_open(earlier, "look up after a boundary");
      expect_open(later, "look up after a boundary");
      expect_in_way(later, 1, set, "look up after a boundary");

      // unpin after a boundary
      w = env.next_boundary();
      wait_until(w - 200);
      route(TB_OP_UNPIN, newcomer, newcomer, 0, 0, 0, none, s, status, "unpin after a boundary", w + 1);
      check(!status[2] && status[3] && status[29:16] == {2'd0, other_set}, $sformatf(
            "unpin after a boundary: status 0x%08h", status));
      expect_counts(newcomer, 0, s, "unpin after a boundary");
      read_reg(TB_CMD_RES_FLAGS, flags);
      check(!flags[1] && flags[3], $sformatf("unpin after a boundary: flags 0x%08h", flags));
      expect_open(earlier, "unpin after a boundary");
      expect_open(later, "unpin after a boundary");
      issue(TB_OP_LOOKUP, newcomer, CLS, 0, 0, 0, status, w);
      expect_counts(newcomer, 0, 64'(first_idle_from(w)), "look up after the unpin");
      wait_cycles(100);
      env.q_force[CLS] = 0;
    endtask
  endclass

  // resets in mid-access
  class test_reset_midway extends table_test;
    stim_table        stim;
    bit        [63:0] taken[$];

    function new();
      super.new("reset_midway");
    endfunction

    // a set that no flow of the test reaches under the key, with a new signature in it
    function bit [63:0] sig_in_free_set(bit [63:0] key, output bit [11:0] set);
      bit used;
      do begin
        set  = 12'(env.rng.below(4096));
        used = 0;
        foreach (stim.sigs[i]) if (set_of(key, stim.sigs[i]) == set) used = 1;
        foreach (taken[i]) if (set_of(key, taken[i]) == set) used = 1;
      end while (used);
      sigs_in_set(key, set, 1, taken);
      return taken[$];
    endfunction

    // the table as the spec leaves it around a key write under full load
    task key_write_under_load();
      bit              [63:0] key_new;
      bit              [63:0] early;
      bit              [63:0] last_old;
      bit              [63:0] first_new;
      bit              [11:0] early_set;
      bit              [11:0] last_set;
      bit              [11:0] new_set;
      bit              [31:0] status;
      bit              [31:0] data;
      bit                     err;
      int                     id_install;
      int                     id_key;
      int                     id_status;
      int                     id_lookup;
      longint unsigned        w0;
      longint                 resume;
      table_verdict_t         found[$];

      key_new = {TB_KEY_RESET[63:32], 32'h2468_ace0};
      early = sig_in_free_set(TB_KEY_RESET, early_set);
      last_old = sig_in_free_set(TB_KEY_RESET, last_set);
      first_new = sig_in_free_set(key_new, new_set);
      command_args(early, 3'd5);

      // install written in w0 and the key in w0+3; the install waits for the first free slot in
      // w0+4 and uses the old key, and a look up written after the key waits for the sweep
      stim.quiet_lead = 0;
      tick();
      w0 = env.tcycle + 20;
      stim.at(w0 + 3, last_old, 3'd5, 14'd100);
      id_install = post_write_at(w0, TB_CMD_CTRL, {29'b0, TB_OP_INSTALL});
      id_key = post_write_at(w0 + 3, TB_HASH_KEY_LO, key_new[31:0]);
      id_status = env.apb_post(0, TB_CMD_STATUS, 0, 4'hf, longint'(w0) + 12);
      id_lookup = env.apb_post(1, TB_CMD_CTRL, {29'b0, TB_OP_LOOKUP}, 4'hf, longint'(w0) + 15);
      apb_wait(id_install, err, data);
      check(!err, "install before the key write refused");
      apb_wait(id_key, err, data);
      check(!err, "key write refused");
      apb_wait(id_status, err, status);
      check(status[1] && !status[2] && !status[3] && status[29:16] == {2'd0, early_set}, $sformatf(
            "install before the key write: status 0x%08h, expected way 0 of set %0d", status, early_set));
      apb_wait(id_lookup, err, data);
      check(!err && env.apb_rsp[id_lookup].complete_cycle == w0 + 17, "look up after the key write not taken");
      check(first_idle_from(w0) == longint'(w0) + 4, $sformatf(
            "install before the key write started in %0d, expected %0d", first_idle_from(w0), w0 + 4));

      // sweep from w0+19 to w0+4122, the look up in w0+4123, descriptors from w0+4124
      wait_until(w0 + 4124 + TB_LATENCY + 4);
      read_reg(TB_CMD_STATUS, status);
      check(status[1] && status[2], $sformatf("look up after the key sweep: status 0x%08h, expected a failure", status));
      resume = -1;
      foreach (log.accepted[i])
      if (log.accepted[i].at > w0 + 3 && resume < 0) resume = longint'(log.accepted[i].at);
      check(resume == longint'(w0) + 4124, $sformatf("first acceptance after the key write in %0d, expected %0d",
                                                    resume, w0 + 4124));
      verdicts_in(last_old, 3'd5, w0 + 3, w0 + 3, found);
      check(found.size() == 1 && !found[0].shared && found[0].flow == {2'd0, last_set},
            "descriptor accepted in the key write's completion cycle not placed under the old key");
      stim.quiet_lead = 40;
      stim.at(env.tcycle + 60, first_new, 3'd5, 14'd100);
      wait_cycles(60 + TB_LATENCY + 4);
      verdicts_in(first_new, 3'd5, w0 + 4124, env.tcycle, found);
      check(found.size() == 1 && !found[0].shared && found[0].flow == {2'd0, new_set},
            "new flow after the key sweep not placed under the new key");
      read_expect(TB_HASH_KEY_LO, key_new[31:0]);
    endtask

    virtual function longint unsigned budget();
      return 130_000;
    endfunction

    // the access is set up in t+3; reset is low from cycle t+3+phase for three cycles
    task reset_in_access(bit [11:0] addr, bit [31:0] data, int phase, output int id);
      longint unsigned t;
      tick();
      t = env.tcycle;
      id = env.apb_post(1, addr, data, 4'hf, longint'(t) + 3);
      wait_until(t + 1 + 64'(phase));
      env.rst_hold = 3;
      while (!env.in_reset) tick();
      check(!env.ports.rst_n && env.ports.apb_psel && (env.ports.apb_penable == (phase == 1)),
            $sformatf("reset did not meet the %s cycle of the access", (phase == 1) ? "access" : "setup"));
    endtask

    task expect_reset_registers(bit [31:0] status_value, bit [31:0] cmd_status_value);
      read_expect(TB_ID, TB_ID_VALUE);
      read_expect(TB_STATUS, status_value);
      read_expect(TB_AGE_LIMIT, TB_AGE_RESET);
      read_expect(TB_SCRUB_CFG, TB_SCRUB_MAX);
      read_expect(TB_HASH_KEY_LO, TB_KEY_RESET[31:0]);
      read_expect(TB_HASH_KEY_HI, TB_KEY_RESET[63:32]);
      for (int i = 0; i < 8; i++) read_expect(TB_SNAP_BASE + 12'(4 * i), 0);
      read_expect(TB_CMD_SIG_LO, 0);
      read_expect(TB_CMD_SIG_HI, 0);
      read_expect(TB_CMD_ARG, 0);
      read_expect(TB_CMD_STATUS, cmd_status_value);
      for (bit [11:0] a = TB_CMD_RES_TAG_LO; a <= TB_CMD_RES_CPREV; a += 4) read_expect(a, 0);
      for (int c = 0; c < 8; c++) read_expect(TB_AR_STATUS + 12'(4 * c), {8'd0, TB_ARMAX_RESET});
      read_expect(TB_WIN_CFG, 16);
      read_expect(TB_TUPD_CFG, 1024);
      for (int c = 0; c < 8; c++) begin
        read_expect(cls_reg(c, TB_CLS_QMIN), 32'h0000_4000);
        read_expect(cls_reg(c, TB_CLS_QMAX), 32'h0001_0000);
        read_expect(cls_reg(c, TB_CLS_ARMIN), {8'd0, TB_ARMIN_RESET});
        read_expect(cls_reg(c, TB_CLS_ARMAX), {8'd0, TB_ARMAX_RESET});
        read_expect(cls_reg(c, TB_CLS_CTRL), 32'h0000_0644);
      end
      for (int p = 0; p < 16; p++) begin
        read_expect(prof_reg(p, 0), 32'h0000_0100);
        read_expect(prof_reg(p, 1), 0);
      end
    endtask

    virtual task body();
      bit              [31:0] status;
      bit              [31:0] flags;
      bit              [31:0] data;
      bit              [63:0] pinned_sig;
      bit              [63:0] fresh[$];
      bit              [63:0] probe;
      bit              [11:0] probe_set;
      bit                     err;
      int                     id;
      longint unsigned        w;
      table_snap_t            snap;
      table_verdict_t         found[$];

      stim = new_stim(10, 400);
      pinned_sig = env.rng.next64();
      probe_set = 12'(env.rng.below(4096));
      probe = sig_for_set(TB_KEY_RESET, probe_set, 32'(env.rng.next64()), 20'(env.rng.next64()));

      // non-reset state, generation 1
      wait_t0();
      write_expect(TB_LFSR_SEED, 32'h0001_2345);
      write_expect(TB_SCRUB_CFG, 6);
      write_expect(TB_AGE_LIMIT, 9);
      write_expect(TB_HASH_KEY_LO, 32'h0123_4567);
      write_expect(TB_WIN_CFG, 14);
      write_expect(TB_TUPD_CFG, 512);
      write_expect(cls_reg(2, TB_CLS_ARMAX), 32'h0040_0000);
      write_expect(cls_reg(2, TB_CLS_CTRL), 32'h0011_0533);
      write_expect(prof_reg(3, 0), 32'h0000_0200);
      write_expect(prof_reg(3, 1), 32'h0000_1000);
      write_expect(TB_COMMIT, 1);
      wait_until(env.init_to + 1);
      wait_window(1);
      check(env.gen == 1, "commit not carried out before the reset");
      command(TB_OP_INSTALL, pinned_sig, 3'd2, 4'd3, 1, 0, status);
      write_expect(TB_FLUSH, 2);
      env.sink.set_random(60);
      write_expect(TB_CMD_SIG_LO, 32'hdead_beef);
      write_expect(TB_CMD_SIG_HI, 32'h0bad_f00d);
      write_expect(TB_CMD_ARG, 32'h1234_0135);
      wait_cycles(2000);
      read_reg(TB_STATUS, status);
      check(status[3] && status[15:8] == 8'd1, $sformatf("STATUS 0x%08h before the reset, expected a flush in generation 1",
                                                        status));

      // the look up written across the reset runs with the reset CMD_SIG and CMD_ARG after the sweep
      reset_in_access(TB_CMD_CTRL, {29'b0, TB_OP_LOOKUP}, 1, id);
      env.sink.mode = RDY_ALWAYS;
      wait_t0();
      apb_wait(id, err, data);
      check(!err && env.apb_rsp[id].complete_cycle == 1, $sformatf(
            "command write across the reset completed in %0d with pslverr %0b",
            env.apb_rsp[id].complete_cycle, err));
      expect_reset_registers(32'h0000_0005, 32'h0000_0001);
      snapshot(3'd2, w, snap);
      check(snap.adm_pkt == 0 && snap.adm_byte == 0 && snap.drp_pkt == 0 && snap.drp_byte == 0,
            "statistics not cleared by the reset");
      wait_until(TB_INIT_VISITS + 20);
      read_reg(TB_CMD_STATUS, status);
      check(status[1] && status[2] && !status[3], $sformatf("command across the reset: status 0x%08h",
                                                           status));
      check(env.first_accept == TB_INIT_VISITS + 1, $sformatf(
            "first descriptor accepted in %0d, expected %0d behind the waiting command",
            env.first_accept, TB_INIT_VISITS + 1));
      command(TB_OP_LOOKUP, pinned_sig, 3'd2, 0, 0, 0, status);
      check(status[2], "pinned flow survived the reset");

      // marks restart at zero
      sigs_in_set(TB_KEY_RESET, 12'(env.rng.below(4096)), 2, fresh);
      command(TB_OP_INSTALL, fresh[0], 3'd2, 0, 0, 0, status);
      read_reg(TB_CMD_RES_FLAGS, flags);
      check(!status[2] && !flags[2], $sformatf("install after the reset: flags 0x%08h, expected mark 0", flags));
      write_expect(TB_FLUSH, 2);
      wait_cycles(TB_SLOT_WAIT + 4);
      command(TB_OP_INSTALL, fresh[1], 3'd2, 0, 0, 0, status);
      read_reg(TB_CMD_RES_FLAGS, flags);
      check(!status[2] && flags[2], $sformatf("install after a flush: flags 0x%08h, expected mark 1", flags));
      read_reg(TB_STATUS, status);
      check(status[15:8] == 0 && status[16+:TB_EPOCH_W] == 0, $sformatf("STATUS 0x%08h after the reset", status));
      wait_cycles(3000);
      snapshot(3'd2, w, snap);
      wait_until(w + TB_LATENCY + 2);
      check_snapshot(3'd2, w, snap, "after the first reset");
      taken.push_back(fresh[0]);
      taken.push_back(fresh[1]);
      key_write_under_load();

      // reset before the key sweep
      env.sink.mode = RDY_NEVER;
      wait_cycles(200);
      check(longint'(env.acc_q.size()) == TB_CREDITS, "credits not all in use before the second reset");
      write_expect(TB_HASH_KEY_HI, 32'h5555_aaaa);
      stim.pool_on = 0;
      reset_in_access(TB_LFSR_SEED, 32'h0000_beef, 0, id);
      env.sink.mode = RDY_ALWAYS;
      stim.at(0, probe, 3'd6, 14'd0);
      wait_t0();
      apb_wait(id, err, data);
      check(!err && env.apb_rsp[id].complete_cycle == 1, "seed write across the reset not completed in T0+1");
      read_expect(TB_LFSR_SEED, 32'h0000_beef);
      read_expect(TB_HASH_KEY_HI, TB_KEY_RESET[63:32]);
      read_expect(TB_STATUS, 32'h0000_0001);
      wait_until(TB_INIT_VISITS + TB_LATENCY + 4);
      verdicts_in(probe, 3'd6, 0, TB_INIT_VISITS + 1, found);
      check(found.size() == 1 && found[0].admit && !found[0].shared &&
            found[0].flow == {2'd0, probe_set}, "first descriptor after the reset not in way 0 of its set under the reset key");
      check(env.resets == 2, $sformatf("%0d resets", env.resets));
    endtask
  endclass

  // long verdict stalls
  class test_sink_stall extends table_test;
    function new();
      super.new("sink_stall");
    endfunction

    virtual function longint unsigned budget();
      return 80_000;
    endfunction

    // CMD_STATUS read carried out in w + offset
    task timed_command(bit [63:0] sig, bit [2:0] cls, longint unsigned w, int offset,
                       output bit [31:0] status);
      int        id;
      int        read_id;
      bit        err;
      bit [31:0] data;
      command_args(sig, cls);
      id = post_write_at(w, TB_CMD_CTRL, {29'b0, TB_OP_LOOKUP});
      read_id = env.apb_post(0, TB_CMD_STATUS, 0, 4'hf, longint'(w) + longint'(offset) - 1);
      apb_wait(id, err, data);
      check(!err, "CMD_CTRL refused");
      apb_wait(read_id, err, status);
      wait_command(data);
    endtask

    virtual task body();
      stim_table              stim;
      bit              [31:0] status;
      bit                     err;
      longint unsigned        a;
      longint unsigned        w;
      longint unsigned        x;
      longint unsigned        stalls;
      longint                 first_after;
      longint unsigned        first_transfer;
      table_snap_t            snap;
      table_snap_t            stall_snap;
      longint unsigned        stall_w;
      longint unsigned        pkts;
      longint unsigned        bytes;

      stim = new_stim(30, 300);
      start();
      wait_cycles(2000);

      // long stall
      env.sink.mode = RDY_NEVER;
      a = env.tcycle + 2;
      wait_cycles(300);
      check(longint'(env.acc_q.size()) == TB_CREDITS, $sformatf("%0d verdicts outstanding in the stall",
                                                      env.acc_q.size()));
      snapshot(3'd3, stall_w, stall_snap);
      accepted_totals(3'd3, stall_w - TB_LATENCY, pkts, bytes);
      check(stall_snap.adm_pkt + stall_snap.drp_pkt == pkts && stall_snap.adm_byte + stall_snap.drp_byte == bytes,
            $sformatf("snapshot in the stall counts %0d packets and %0d bytes, accepted %0d and %0d",
                      stall_snap.adm_pkt + stall_snap.drp_pkt, stall_snap.adm_byte + stall_snap.drp_byte,
                      pkts, bytes));

      // with no acceptance a command starts in its completion cycle w and its result shows in w+9
      w = env.tcycle + 20;
      timed_command(stim.sigs[0], stim.classes[0], w, 8, status);
      check(status[0] && !status[1], $sformatf("CMD_STATUS 0x%08h read in w+8, expected busy", status));
      w = env.tcycle + 20;
      timed_command(stim.sigs[1], stim.classes[1], w, 9, status);
      check(!status[0] && status[1], $sformatf("CMD_STATUS 0x%08h read in w+9, expected done", status));

      // a flush marker starts in its completion cycle and the sweep visits a set in every cycle
      w = env.tcycle + 20;
      write_at(w, TB_FLUSH, 5, err);
      check(!err, "FLUSH refused in the stall");
      x = w + 4096;
      wait_until(x - 10);
      write_at(x + 2, TB_FLUSH, 6, err);
      check(!err, "FLUSH completing two cycles after the last visit refused");
      x = x + 2 + 4096;
      wait_until(x - 10);
      write_at(x + 1, TB_FLUSH, 6, err);
      check(err, "FLUSH completing in the cycle after the last visit accepted");
      check(longint'(env.n_accepted) - longint'(log.verdicts.size()) == TB_CREDITS && !log.accepted_at.exists(env.tcycle),
            "descriptor accepted in the stall");

      // the first transfer frees a credit for the cycle after next
      env.sink.mode = RDY_ALWAYS;
      stalls = env.n_credit_stall;
      wait_cycles(100);
      first_transfer = '1;
      foreach (log.verdicts[i]) if (log.verdicts[i].transfer > a && log.verdicts[i].transfer < first_transfer)
        first_transfer = log.verdicts[i].transfer;
      first_after = -1;
      foreach (log.accepted[i])
      if (log.accepted[i].at > a + 40 && first_after < 0) first_after = longint'(log.accepted[i].at);
      check(first_after == longint'(first_transfer) + 2, $sformatf(
            "first transfer after the stall in %0d, first acceptance in %0d", first_transfer, first_after));
      check_snapshot(3'd3, stall_w, stall_snap, "snapshot in the stall");

      // long off bursts
      env.sink.set_burst(1, 8, 200, 2000);
      wait_cycles(25_000);
      check(env.n_credit_stall > stalls + 10_000, "the bursty sink did not stall for long");

      // final counters
      env.sink.mode = RDY_ALWAYS;
      stim.pool_on = 0;
      wait_cycles(100);
      for (int c = 0; c < 8; c++) begin
        snapshot(3'(c), w, snap);
        check_snapshot(3'(c), w, snap, "final");
        accepted_totals(3'(c), w, pkts, bytes);
        check(snap.adm_pkt + snap.drp_pkt == pkts, "final snapshot misses descriptors");
      end
    endtask
  endclass

  // flush and scrub visits one cycle before and after descriptors of the set they visit
  class test_sweep_in_flight extends table_test;
    stim_table stim;

    function new();
      super.new("sweep_in_flight");
    endfunction

    virtual function longint unsigned budget();
      return 330_000;
    endfunction

    // a sweep whose first slot is from visits set k in the (k+1)-th cycle without an acceptance
    function longint visit_of(longint unsigned from, int k);
      int n;
      n = 0;
      for (longint unsigned t = from; t <= env.tcycle; t++) begin
        if (!log.accepted_at.exists(t)) begin
          if (n == k) return longint'(t);
          n++;
        end
      end
      return -1;
    endfunction

    // descriptors in every other cycle from x, so that the visit of set k lands in x+13 between the
    // seventh and eighth of them
    function void block(longint unsigned x, bit [63:0] sigs[$], bit [2:0] classes[$]);
      foreach (sigs[i]) stim.at(x + 64'(2 * i), sigs[i], classes[i], stim.pick_len());
    endfunction

    // two blocks for sets k1 < k2 of a sweep whose first slot is from; returns the two visit cycles
    function void plan_blocks(longint unsigned from, int k1, int k2, bit [63:0] sigs1[$],
                              bit [2:0] classes1[$], bit [63:0] sigs2[$], bit [2:0] classes2[$],
                              output longint unsigned visit1, output longint unsigned visit2);
      longint unsigned x1;
      longint unsigned x2;
      x1 = from + 64'(k1 - 6);
      x2 = x1 + 64'(k2) - 64'(k1) + 12;
      block(x1, sigs1, classes1);
      block(x2, sigs2, classes2);
      visit1 = x1 + 13;
      visit2 = x2 + 13;
    endfunction

    task expect_entry(bit [63:0] sig, bit [2:0] cls, int way, bit [11:0] set, longint unsigned from,
                      string what, output bit [31:0] flags);
      bit              [31:0] status;
      bit              [31:0] ct;
      bit              [31:0] cprev;
      longint                 s;
      longint unsigned        exp_ct;
      longint unsigned        exp_cprev;
      look_up(sig, cls, status, s);
      read_result(flags, ct, cprev);
      expected_counts(sig, cls, from, 64'(s), exp_ct, exp_cprev);
      check(!status[2] && status[29:16] == {2'(way), set} && 64'(ct) == exp_ct && 64'(cprev) == exp_cprev,
            $sformatf("%s: status 0x%08h ct %0d cprev %0d, expected way %0d of set %0d, ct %0d cprev %0d",
                      what, status, ct, cprev, way, set, exp_ct, exp_cprev));
    endtask

    function void expect_way(bit [63:0] sig, bit [2:0] cls, longint unsigned from, int way,
                             bit [11:0] set, string what);
      table_verdict_t found[$];
      verdicts_in(sig, cls, from, env.tcycle, found);
      check(found.size() != 0, $sformatf("%s: no verdicts", what));
      expect_in_way(found, way, set, what);
    endfunction

    function void expect_visits(string sweep, longint unsigned from, int k1, int k2,
                                longint unsigned visit1, longint unsigned visit2);
      check(visit_of(from, k1) == longint'(visit1) && visit_of(from, k2) == longint'(visit2), $sformatf(
            "%s visits of sets %0d and %0d in %0d and %0d, planned for %0d and %0d", sweep, k1, k2,
            visit_of(from, k1), visit_of(from, k2), visit1, visit2));
    endfunction

    // way 0 of sets k1 and k2 holds the flow that came back around the visit
    task expect_returned(bit [63:0] sig1, bit [63:0] sig2, bit [2:0] cls, int k1, int k2,
                         longint unsigned from, string what1, string what2);
      bit [31:0] flags;
      expect_way(sig1, cls, from, 0, 12'(k1), what1);
      expect_way(sig2, cls, from, 0, 12'(k2), what2);
      expect_entry(sig1, cls, 0, 12'(k1), from, what1, flags);
      expect_entry(sig2, cls, 0, 12'(k2), from, what2, flags);
    endtask

    virtual task body();
      bit              [63:0] f1[$];
      bit              [63:0] f2[$];
      bit              [63:0] s3[$];
      bit              [63:0] s4[$];
      bit              [63:0] sigs1[$];
      bit              [63:0] sigs2[$];
      bit              [ 2:0] classes1[$];
      bit              [ 2:0] classes2[$];
      bit              [31:0] status;
      bit              [31:0] flags;
      bit                     err;
      int                     k1;
      int                     k2;
      int                     k3;
      int                     k4;
      longint unsigned        m;
      longint unsigned        b;
      longint unsigned        visit1;
      longint unsigned        visit2;

      stim = new_stim(30);
      k1 = 300 + int'(env.rng.below(500));
      k2 = k1 + 100 + int'(env.rng.below(500));
      k3 = 1500 + int'(env.rng.below(500));
      k4 = k3 + 100 + int'(env.rng.below(500));
      sigs_in_set(TB_KEY_RESET, 12'(k1), 3, f1);
      sigs_in_set(TB_KEY_RESET, 12'(k2), 3, f2);
      sigs_in_set(TB_KEY_RESET, 12'(k3), 3, s3);
      sigs_in_set(TB_KEY_RESET, 12'(k4), 3, s4);

      // scrub every 16 windows of 2^14 cycles, and flows stale after four windows
      wait_t0();
      write_expect(TB_AGE_LIMIT, 4);
      write_expect(TB_SCRUB_CFG, 4);
      set_window(14);
      write_expect(TB_COMMIT, 1);
      wait_until(env.init_to + 1);

      // flush sets: unpinned class 3 in way 0, class 5 in way 1, pinned class 3 in way 2
      stim.at(env.tcycle + 50, f1[0], 3'd3, 14'd100);
      stim.at(env.tcycle + 52, f1[1], 3'd5, 14'd100);
      stim.at(env.tcycle + 54, f2[0], 3'd3, 14'd100);
      stim.at(env.tcycle + 56, f2[1], 3'd5, 14'd100);
      wait_cycles(100);
      command(TB_OP_INSTALL, f1[2], 3'd3, 0, 1, 0, status);
      command(TB_OP_INSTALL, f2[2], 3'd3, 0, 1, 0, status);

      // the unpinned flow of set k1 comes back one cycle before the visit, that of set k2 one after
      sigs1 = '{f1[2], f1[1], f1[2], f1[1], f1[2], f1[1], f1[0], f1[2], f1[0], f1[1], f1[2], f1[0]};
      classes1 = '{3'd3, 3'd5, 3'd3, 3'd5, 3'd3, 3'd5, 3'd3, 3'd3, 3'd3, 3'd5, 3'd3, 3'd3};
      sigs2 = '{f2[1], f2[2], f2[1], f2[2], f2[1], f2[2], f2[2], f2[0], f2[2], f2[1], f2[0], f2[2]};
      classes2 = '{3'd5, 3'd3, 3'd5, 3'd3, 3'd5, 3'd3, 3'd3, 3'd3, 3'd3, 3'd5, 3'd3, 3'd3};
      m = env.tcycle + 30;
      plan_blocks(m + 1, k1, k2, sigs1, classes1, sigs2, classes2, visit1, visit2);
      write_at(m, TB_FLUSH, 3, err);
      check(!err, "FLUSH refused");
      wait_until(m + 4096 + 30);
      read_reg(TB_STATUS, status);
      check(!status[3], "flush sweep still running");
      check(first_idle_from(m) == longint'(m), "flush marker not started in its completion cycle");
      expect_visits("flush", m + 1, k1, k2, visit1, visit2);
      expect_returned(f1[0], f2[0], 3'd3, k1, k2, m + 1, "flow inserted before the flush visit",
                      "flow inserted after the flush visit");
      expect_entry(f1[1], 3'd5, 1, 12'(k1), 0, "other class in set k1", flags);
      expect_entry(f2[1], 3'd5, 1, 12'(k2), 0, "other class in set k2", flags);
      expect_entry(f1[2], 3'd3, 2, 12'(k1), 0, "pinned flow updated before the flush visit", flags);
      check(flags[1] && flags[2], $sformatf("pinned flow of set k1: flags 0x%08h, expected the new mark", flags));
      expect_entry(f2[2], 3'd3, 2, 12'(k2), 0, "pinned flow updated after the flush visit", flags);
      check(flags[1] && flags[2], $sformatf("pinned flow of set k2: flags 0x%08h, expected the new mark", flags));

      // scrub sets: stale class 6 in way 0, pinned class 1 in way 1, class 6 kept live in way 2
      stim.at(env.tcycle + 50, s3[0], 3'd6, 14'd200);
      stim.at(env.tcycle + 52, s4[0], 3'd6, 14'd200);
      wait_cycles(100);
      command(TB_OP_INSTALL, s3[1], 3'd1, 0, 1, 0, status);
      command(TB_OP_INSTALL, s4[1], 3'd1, 0, 1, 0, status);
      for (int window = 0; window <= 12; window += 3) begin
        wait_window(64'(window));
        stim.at(env.tcycle + 50, s3[2], 3'd6, stim.pick_len());
        stim.at(env.tcycle + 52, s4[2], 3'd6, stim.pick_len());
        wait_cycles(60);
      end
      wait_window(15);
      b = env.next_boundary();
      for (int i = 0; i < 4; i++) begin
        stim.at(env.tcycle + 100 + 64'(8 * i), s3[1], 3'd1, stim.pick_len());
        stim.at(env.tcycle + 102 + 64'(8 * i), s3[2], 3'd6, stim.pick_len());
        stim.at(env.tcycle + 104 + 64'(8 * i), s4[1], 3'd1, stim.pick_len());
        stim.at(env.tcycle + 106 + 64'(8 * i), s4[2], 3'd6, stim.pick_len());
      end

      // the pinned flow of set k3 is updated one cycle before the visit, that of k4 one after, and
      // the stale flow the other way round
      sigs1 = '{s3[2], s3[2], s3[2], s3[2], s3[2], s3[2], s3[1], s3[0], s3[1], s3[2], s3[0], s3[1]};
      classes1 = '{3'd6, 3'd6, 3'd6, 3'd6, 3'd6, 3'd6, 3'd1, 3'd6, 3'd1, 3'd6, 3'd6, 3'd1};
      sigs2 = '{s4[2], s4[2], s4[2], s4[2], s4[2], s4[2], s4[0], s4[1], s4[0], s4[2], s4[1], s4[0]};
      classes2 = '{3'd6, 3'd6, 3'd6, 3'd6, 3'd6, 3'd6, 3'd6, 3'd1, 3'd6, 3'd6, 3'd1, 3'd6};
      plan_blocks(b + 1, k3, k4, sigs1, classes1, sigs2, classes2, visit1, visit2);
      wait_until(b + 1);
      read_reg(TB_STATUS, status);
      check(status[4], "scrub pass not running after the boundary into epoch 16");
      wait_until(b + 4104 + 30);
      read_reg(TB_STATUS, status);
      check(!status[4], "scrub pass still running");
      expect_visits("scrub", b + 1, k3, k4, visit1, visit2);
      expect_returned(s3[0], s4[0], 3'd6, k3, k4, b + 1, "stale flow back after the scrub visit",
                      "stale flow back before the scrub visit");
      expect_entry(s3[1], 3'd1, 1, 12'(k3), 0, "pinned flow updated before the scrub visit", flags);
      expect_entry(s4[1], 3'd1, 1, 12'(k4), 0, "pinned flow updated after the scrub visit", flags);
      expect_entry(s3[2], 3'd6, 2, 12'(k3), 0, "live flow of set k3", flags);
      expect_entry(s4[2], 3'd6, 2, 12'(k4), 0, "live flow of set k4", flags);
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    test_ct_max_length  t_ct;
    test_table_overload t_overload;
    test_cmd_in_flight  t_in_flight;
    test_reset_midway   t_reset;
    test_sink_stall     t_stall;
    test_sweep_in_flight t_sweep;
    case (name)
      "ct_max_length": begin
        t_ct = new();
        return t_ct;
      end
      "table_overload": begin
        t_overload = new();
        return t_overload;
      end
      "cmd_in_flight": begin
        t_in_flight = new();
        return t_in_flight;
      end
      "reset_midway": begin
        t_reset = new();
        return t_reset;
      end
      "sink_stall": begin
        t_stall = new();
        return t_stall;
      end
      "sweep_in_flight": begin
        t_sweep = new();
        return t_sweep;
      end
      default: return null;
    endcase
  endfunction
endpackage
