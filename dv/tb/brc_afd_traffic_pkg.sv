package brc_afd_traffic_pkg;
  import brc_afd_model_pkg::*;
  import brc_afd_tb_pkg::*;

  // classes share one file, and base-class hooks leave some arguments unused
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */

  // egress drain of 25e9 / 384e6 bytes per cycle
  localparam real LINK_BYTES = 3125.0 / 48.0;
  localparam real NEVER = 1.0e30;

  virtual class brc_afd_source;
    string           name;
    bit [63:0]       sig;
    bit [2:0]        cls;
    real             weight = 1.0;
    // offered rate in bytes per cycle, or zero for a source that takes whatever it is given
    real             demand;
    longint unsigned sent_bytes;
    longint unsigned sent_packets;
    longint unsigned admitted_bytes;
    longint unsigned dropped_packets;

    // earliest cycle at which the source wants to send, or NEVER while it is held back
    pure virtual function real due(longint unsigned cycle);

    pure virtual function bit [13:0] send(longint unsigned cycle);

    // depart is the cycle at which an admitted packet has left the egress queue
    virtual function void verdict(longint unsigned cycle, bit admit, bit [13:0] len, real depart);
    endfunction

    virtual function string kind();
      return "cbr";
    endfunction

    function void count_send(bit [13:0] len);
      sent_bytes += 64'(len);
      sent_packets++;
    endfunction

    function void count_verdict(bit admit, bit [13:0] len);
      if (admit) admitted_bytes += 64'(len);
      else dropped_packets++;
    endfunction
  endclass

  // constant bit rate, deaf to drops
  class brc_afd_cbr_source extends brc_afd_source;
    real         rate;
    int unsigned length;
    real         next_at;

    function new(string flow_name, bit [63:0] flow_sig, bit [2:0] flow_cls, real bytes_per_cycle,
                 int unsigned bytes, real start);
      name = flow_name;
      sig = flow_sig;
      cls = flow_cls;
      rate = bytes_per_cycle;
      demand = bytes_per_cycle;
      length = bytes;
      next_at = start;
    endfunction

    virtual function real due(longint unsigned cycle);
      return next_at;
    endfunction

    // a late source keeps its schedule and catches up, so that its mean rate stays exact
    virtual function bit [13:0] send(longint unsigned cycle);
      next_at += real'(length) / rate;
      count_send(14'(length));
      return 14'(length);
    endfunction

    virtual function void verdict(longint unsigned cycle, bit admit, bit [13:0] len, real depart);
      count_verdict(admit, len);
    endfunction
  endclass

  // Window-based AIMD sender in congestion avoidance. An admitted packet is acknowledged delay cycles
  // after it has left the egress queue, a dropped one is reported delay cycles after its verdict.
  // One loss event cuts the window once: losses of packets sent before the last cut are ignored.
  class brc_afd_aimd_source extends brc_afd_source;
    int unsigned     mss;
    longint unsigned delay;
    // segments added per round trip, and the share of the window kept on a loss event
    real             increase = 1.0;
    real             backoff = 0.5;
    real             cwnd;
    real             inflight;
    real             paced_at;
    longint          cut_at = -1;
    int unsigned     cuts;
    real             cwnd_min = NEVER;
    real             cwnd_max;
    longint unsigned outstanding[$];
    longint unsigned ack_at[$];
    longint unsigned loss_at[$];
    longint unsigned loss_sent[$];

    function new(string flow_name, bit [63:0] flow_sig, bit [2:0] flow_cls, int unsigned segment,
                 longint unsigned reaction_delay, int unsigned initial_segments, real start);
      name = flow_name;
      sig = flow_sig;
      cls = flow_cls;
      mss = segment;
      delay = reaction_delay;
      cwnd = real'(initial_segments * segment);
      paced_at = start;
    endfunction

    virtual function string kind();
      return "aimd";
    endfunction

    // acknowledgements and losses due by this cycle, oldest first
    function void settle(longint unsigned cycle);
      forever begin
        bit ack_first;
        bit ack_ready;
        bit loss_ready;
        ack_ready = ack_at.size() != 0 && ack_at[0] <= cycle;
        loss_ready = loss_at.size() != 0 && loss_at[0] <= cycle;
        if (!ack_ready && !loss_ready) break;
        ack_first = ack_ready && (!loss_ready || ack_at[0] <= loss_at[0]);
        inflight -= real'(mss);
        if (ack_first) begin
          void'(ack_at.pop_front());
          cwnd += increase * real'(mss) * real'(mss) / cwnd;
        end else begin
          longint unsigned at;
          longint unsigned sent;
          at = loss_at.pop_front();
          sent = loss_sent.pop_front();
          if (longint'(sent) > cut_at) begin
            cwnd = cwnd * backoff;
            if (cwnd < 2.0 * real'(mss)) cwnd = 2.0 * real'(mss);
            cut_at = longint'(at);
            cuts++;
          end
        end
        if (cwnd > cwnd_max) cwnd_max = cwnd;
        if (cuts != 0 && cwnd < cwnd_min) cwnd_min = cwnd;
      end
    endfunction

    // paced at the line rate of its own host link
    virtual function real due(longint unsigned cycle);
      settle(cycle);
      if (inflight + real'(mss) > cwnd) return NEVER;
      return (paced_at > real'(cycle)) ? paced_at : real'(cycle);
    endfunction

    virtual function bit [13:0] send(longint unsigned cycle);
      inflight += real'(mss);
      outstanding.push_back(cycle);
      paced_at = real'(cycle) + real'(mss) / LINK_BYTES;
      count_send(14'(mss));
      return 14'(mss);
    endfunction

    virtual function void verdict(longint unsigned cycle, bit admit, bit [13:0] len, real depart);
      longint unsigned sent;
      sent = outstanding.pop_front();
      count_verdict(admit, len);
      if (admit) begin
        ack_at.push_back(longint'($ceil(depart)) + delay);
      end else begin
        loss_at.push_back(cycle + delay);
        loss_sent.push_back(sent);
      end
    endfunction
  endclass

  // One descriptor stream from many sources: the source that has waited longest goes first, ties in
  // rotation. Every verdict is passed back to its source, logged, and, when admitted, placed in a
  // shadow of the egress queue that gives its departure time.
  class brc_afd_merge_stim extends brc_afd_stim;
    brc_afd_source   sources[$];
    int              index_of[bit [66:0]];
    bit              enabled = 0;
    int unsigned     rotate;
    real             busy_until;
    int              log_fd;
    longint unsigned verdicts;
    longint unsigned shared_verdicts;
    longint unsigned foreign_verdicts;

    // admitted packets in departure order
    int              dep_flow[$];
    real             dep_end[$];
    int unsigned     dep_len[$];

    function void add(brc_afd_source s);
      index_of[{s.cls, s.sig}] = sources.size();
      sources.push_back(s);
    endfunction

    function void open_log(string path);
      log_fd = $fopen(path, "w");
      if (log_fd == 0) $display("WARNING cannot open %s", path);
      else $fdisplay(log_fd, "cycle,sig,class,len,admit,shared,flow");
    endfunction

    function void close_log();
      if (log_fd != 0) $fclose(log_fd);
      log_fd = 0;
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      int  pick;
      real best;
      sig = '0;
      cls = '0;
      len = '0;
      if (!enabled || sources.size() == 0) return 0;

      pick = -1;
      best = NEVER;
      for (int k = 0; k < sources.size(); k++) begin
        int  i;
        real d;
        i = int'((rotate + 32'(k)) % 32'(sources.size()));
        d = sources[i].due(cycle);
        if (d <= real'(cycle) && d < best) begin
          best = d;
          pick = i;
        end
      end
      if (pick < 0) return 0;

      rotate = 32'(pick + 1) % 32'(sources.size());
      sig = sources[pick].sig;
      cls = sources[pick].cls;
      len = sources[pick].send(cycle);
      return 1;
    endfunction

    virtual function void on_verdict(longint unsigned cycle, bit [63:0] sig, bit [2:0] cls, bit [13:0] len,
                                     bit admit, bit shared, bit [13:0] flow);
      int  i;
      real depart;
      verdicts++;
      if (shared) shared_verdicts++;
      if (log_fd != 0) $fdisplay(log_fd, "%0d,%016h,%0d,%0d,%0d,%0d,%0d", cycle, sig, cls, len, admit, shared, flow);
      if (!index_of.exists({cls, sig})) begin
        foreign_verdicts++;
        return;
      end
      i = index_of[{cls, sig}];

      depart = 0.0;
      if (admit && len != 0) begin
        if (busy_until < real'(cycle)) busy_until = real'(cycle);
        busy_until += real'(len) / LINK_BYTES;
        depart = busy_until;
        dep_flow.push_back(i);
        dep_end.push_back(depart);
        dep_len.push_back(32'(len));
      end
      sources[i].verdict(cycle, admit, len, depart);
    endfunction

    // bytes of each source that left the queue in cycles [from, to), the drain being a fluid; departures
    // are in order, so the scan starts at the first packet that ends after from
    function void departed(real from, real to, ref real bytes[]);
      int lo;
      int hi;
      bytes = new[sources.size()];
      foreach (bytes[i]) bytes[i] = 0.0;
      lo = 0;
      hi = dep_end.size();
      while (lo < hi) begin
        int mid;
        mid = (lo + hi) / 2;
        if (dep_end[mid] <= from) lo = mid + 1;
        else hi = mid;
      end
      for (int k = lo; k < dep_end.size(); k++) begin
        real s;
        real e;
        e = dep_end[k];
        s = e - real'(dep_len[k]) / LINK_BYTES;
        if (s >= to) break;
        if (s < from) s = from;
        if (e > to) e = to;
        if (e > s) bytes[dep_flow[k]] += (e - s) * LINK_BYTES;
      end
    endfunction
  endclass

  typedef struct {
    longint unsigned adm_bytes;
    longint unsigned drp_bytes;
    longint unsigned adm_pkts;
    longint unsigned drp_pkts;
    longint unsigned held_pkts;
    longint unsigned r_only_drops;
    longint unsigned c_drops;
    real             admit_expect;
    real             admit_var;
  } afd_trace_flow_t;

  typedef struct {
    longint unsigned start;
    longint unsigned length;
    longint unsigned ar_end;
    longint unsigned ar_min;
    longint unsigned ar_max;
    real             ar_mean;
    int unsigned     ar_rises;
    int unsigned     ar_falls;
    longint unsigned avg_min;
    longint unsigned avg_max;
    real             avg_mean;
    real             below_qmin;
    real             above_qmax;
    real             depth_mean;
    longint unsigned depth_max;
    longint unsigned qmin;
    longint unsigned qmax;
  } afd_trace_window_t;

  // A descriptor is dropped on C or on R when u is below a threshold of its counts, so its chance of
  // admission for a uniform u is what lies at or above the larger threshold.
  function automatic longint unsigned drop_threshold(bit [27:0] count, bit [27:0] allot);
    longint unsigned keep;
    if (count == 0) return 0;
    keep = (64'(allot) << 16) / 64'(count);
    return (keep >= 65536) ? 0 : 65536 - keep;
  endfunction

  function automatic longint unsigned r_threshold(brc_afd_verdict_t v);
    return drop_threshold(v.r, v.aprev);
  endfunction

  function automatic real admit_chance(brc_afd_verdict_t v);
    longint unsigned thr_r;
    longint unsigned thr_c;
    thr_r = r_threshold(v);
    thr_c = drop_threshold(v.c, v.acur);
    return real'(65536 - ((thr_r > thr_c) ? thr_r : thr_c)) / 65536.0;
  endfunction

  // Per-window trace of the class and of every flow of an experiment. Counts, AR and the averaged
  // depth are read from the reference model, which predicts the block bit-exactly.
  class brc_afd_trace extends brc_afd_observer;
    brc_afd_env        env;
    brc_afd_merge_stim merge;
    string             path;
    int unsigned       cls;
    int                base;
    afd_trace_window_t windows[$];
    afd_trace_flow_t   flows[$];
    longint unsigned   count[$];
    real               weight[$];
    longint unsigned   allot[$];
    int unsigned       cuts[$];
    real               cwnd_end[$];
    real               cwnd_peak[$];

    // running window
    longint unsigned   cycles;
    longint unsigned   below;
    longint unsigned   above;
    real               ar_sum;
    real               avg_sum;
    real               depth_sum;
    afd_trace_window_t now;
    longint unsigned   ar_last;
    int unsigned       cuts_last[];
    real               peak[];

    function new(brc_afd_env trace_env, brc_afd_merge_stim trace_merge, int unsigned trace_class,
                 string trace_path);
      env = trace_env;
      merge = trace_merge;
      cls = trace_class;
      path = trace_path;
      base = env.boundaries.size();
      cuts_last = new[merge.sources.size()];
      peak = new[merge.sources.size()];
      ar_last = 64'(env.model.get_ar(cls));
      restart();
    endfunction

    function void restart();
      cycles = 0;
      below = 0;
      above = 0;
      ar_sum = 0.0;
      avg_sum = 0.0;
      depth_sum = 0.0;
      now = '{default: 0};
      now.ar_min = '1;
      now.avg_min = '1;
      foreach (peak[i]) peak[i] = 0.0;
    endfunction

    function afd_trace_flow_t slot(int w, int i);
      afd_trace_flow_t empty;
      empty = '{default: 0};
      while (flows.size() < (w + 1) * merge.sources.size()) flows.push_back(empty);
      return flows[w*merge.sources.size()+i];
    endfunction

    virtual function void on_cycle(longint unsigned cycle);
      longint unsigned ar;
      longint unsigned avg;
      longint unsigned depth;
      brc_afd_aimd_source aimd;

      ar = 64'(env.model.get_ar(cls));
      avg = env.model.fs_avg[cls] >> 16;
      depth = env.queue.depth[cls];
      cycles++;
      ar_sum += real'(ar);
      avg_sum += real'(avg);
      depth_sum += real'(depth);
      if (ar > ar_last) now.ar_rises++;
      if (ar < ar_last) now.ar_falls++;
      ar_last = ar;
      if (ar < now.ar_min) now.ar_min = ar;
      if (ar > now.ar_max) now.ar_max = ar;
      if (avg < now.avg_min) now.avg_min = avg;
      if (avg > now.avg_max) now.avg_max = avg;
      if (avg < 64'(env.model.bk_qmin[env.model.act][cls])) below++;
      if (avg >= 64'(env.model.bk_qmax[env.model.act][cls])) above++;
      if (depth > now.depth_max) now.depth_max = depth;
      foreach (merge.sources[i])
        if ($cast(aimd, merge.sources[i]) && aimd.cwnd > peak[i]) peak[i] = aimd.cwnd;

      // the window ends with this cycle; its counts are the model's Cprev from here on
      if (env.boundaries.size() > base && env.boundaries[env.boundaries.size()-1] == cycle) begin
        int w;
        w = env.boundaries.size() - 1 - base;
        now.start = env.boundaries[env.boundaries.size()-2] + 1;
        now.length = cycle + 1 - now.start;
        now.ar_end = ar;
        now.ar_mean = ar_sum / real'(cycles);
        now.avg_mean = avg_sum / real'(cycles);
        now.below_qmin = real'(below) / real'(cycles);
        now.above_qmax = real'(above) / real'(cycles);
        now.depth_mean = depth_sum / real'(cycles);
        now.qmin = 64'(env.model.bk_qmin[env.model.act][cls]);
        now.qmax = 64'(env.model.bk_qmax[env.model.act][cls]);
        if (w >= 0) begin
          windows.push_back(now);
          foreach (merge.sources[i]) begin
            bit live;
            bit pinned;
            bit [2:0] entry_cls;
            bit [3:0] prof;
            bit [51:0] tag;
            bit [27:0] ct;
            bit [27:0] cprev;
            longint unsigned a14;
            int idx;
            prof = 0;
            cprev = 0;
            idx = env.model.find_flow(merge.sources[i].sig, merge.sources[i].cls);
            if (idx >= 0) env.model.get_entry(14'(idx), live, pinned, entry_cls, prof, tag, ct, cprev);
            a14 = (64'(env.model.bk_weight[env.model.act][prof]) * ar) >> 11;
            if (a14 < 64'(env.model.bk_floor[env.model.act][prof])) a14 = 64'(env.model.bk_floor[env.model.act][prof]);
            count.push_back(64'(cprev));
            weight.push_back(real'(env.model.bk_weight[env.model.act][prof]) / 256.0);
            allot.push_back(a14);
            cuts.push_back(0);
            cwnd_end.push_back(0.0);
            cwnd_peak.push_back(peak[i]);
            if ($cast(aimd, merge.sources[i])) begin
              cuts[cuts.size()-1] = aimd.cuts - cuts_last[i];
              cuts_last[i] = aimd.cuts;
              cwnd_end[cwnd_end.size()-1] = aimd.cwnd;
            end
          end
        end
        restart();
      end
    endfunction

    virtual function void on_verdict(afd_acc_t d, brc_afd_verdict_t v, bit admit);
      int n;
      int w;
      int i;
      real chance;
      afd_trace_flow_t f;
      if (!merge.index_of.exists({d.cls, d.sig})) return;
      i = merge.index_of[{d.cls, d.sig}];
      n = env.boundaries.size();
      while (n > 0 && env.boundaries[n-1] >= d.cycle) n--;
      w = n - base;
      if (w < 0) return;
      f = slot(w, i);
      chance = admit_chance(v);
      f.admit_expect += chance;
      f.admit_var += chance * (1.0 - chance);
      if (v.hold) f.held_pkts++;
      if (admit) begin
        f.adm_bytes += 64'(d.len);
        f.adm_pkts++;
      end else begin
        f.drp_bytes += 64'(d.len);
        f.drp_pkts++;
        if (64'(v.u) < drop_threshold(v.c, v.acur)) f.c_drops++;
        else f.r_only_drops++;
      end
      flows[w*merge.sources.size()+i] = f;
    endfunction

    // One row per window and flow. R is the count of the window before, C the count of the window,
    // both from the model; ar and allot are in bytes per 2^14 cycles at the end of the window.
    virtual function void finish();
      int fd;
      int n;
      n = merge.sources.size();
      fd = $fopen(path, "w");
      if (fd == 0) begin
        env.error($sformatf("cannot open the trace %s", path));
        return;
      end
      $fdisplay(fd, "%s", {"window,start,length,ar,ar_min,ar_max,ar_mean,ar_rises,ar_falls,avg_min,avg_mean,",
                     "avg_max,below_qmin,above_qmax,depth_mean,depth_max,qmin,qmax,flow,weight,r,c,allot,",
                     "adm_bytes,drp_bytes,adm_pkts,drp_pkts,held_pkts,r_only_drops,c_drops,admit_expect,admit_var,",
                     "cuts,cwnd,cwnd_peak"});
      foreach (windows[w]) begin
        afd_trace_window_t x;
        x = windows[w];
        for (int i = 0; i < n; i++) begin
          afd_trace_flow_t f;
          longint unsigned r;
          f = slot(w, i);
          r = (w == 0) ? 0 : count[(w-1)*n+i];
          if (count[w*n+i] != f.adm_bytes + f.drp_bytes)
            env.error($sformatf("trace: flow %s counted %0d bytes in window %0d, verdicts carry %0d",
                                merge.sources[i].name, count[w*n+i], w + 1, f.adm_bytes + f.drp_bytes));
          $fdisplay(fd, "%0d,%0d,%0d,%.3f,%.3f,%.3f,%.3f,%0d,%0d,%0d,%.1f,%0d,%.4f,%.4f,%.1f,%0d,%0d,%0d,%s,%.3f,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%.3f,%.3f,%0d,%.0f,%.0f",
                    w + 1, x.start, x.length, real'(x.ar_end) / 8.0, real'(x.ar_min) / 8.0,
                    real'(x.ar_max) / 8.0, x.ar_mean / 8.0, x.ar_rises, x.ar_falls, x.avg_min, x.avg_mean,
                    x.avg_max, x.below_qmin, x.above_qmax, x.depth_mean, x.depth_max, x.qmin, x.qmax,
                    merge.sources[i].name, weight[w*n+i], r, count[w*n+i], allot[w*n+i],
                    f.adm_bytes, f.drp_bytes, f.adm_pkts, f.drp_pkts, f.held_pkts, f.r_only_drops, f.c_drops,
                    f.admit_expect, f.admit_var, cuts[w*n+i], cwnd_end[w*n+i], cwnd_peak[w*n+i]);
        end
      end
      $fclose(fd);
    endfunction
  endclass

  // weighted max-min fair shares by water filling; a demand of zero is unlimited
  function automatic void maxmin_shares(real demand[], real weight[], real capacity, ref real share[]);
    bit  fixed[];
    real left;
    int  open;
    share = new[demand.size()];
    fixed = new[demand.size()];
    left = capacity;
    open = demand.size();
    while (open > 0) begin
      real wsum;
      real level;
      bit  any;
      wsum = 0.0;
      foreach (demand[i]) if (!fixed[i]) wsum += weight[i];
      level = left / wsum;
      any = 0;
      foreach (demand[i]) begin
        if (!fixed[i] && demand[i] > 0.0 && demand[i] <= level * weight[i]) begin
          share[i] = demand[i];
          fixed[i] = 1;
          left -= demand[i];
          open--;
          any = 1;
        end
      end
      if (!any) begin
        foreach (demand[i]) if (!fixed[i]) share[i] = level * weight[i];
        open = 0;
      end
    end
  endfunction

  function automatic real jain_index(real x[], real z[]);
    real s;
    real q;
    s = 0.0;
    q = 0.0;
    foreach (x[i]) begin
      s += x[i] / z[i];
      q += (x[i] / z[i]) * (x[i] / z[i]);
    end
    return (q == 0.0) ? 0.0 : s * s / (real'(x.size()) * q);
  endfunction

  // controller settings written to the shadow bank of one class
  typedef struct {
    int unsigned k;
    int unsigned tupd;
    int unsigned qmin;
    int unsigned qmax;
    int unsigned armin;
    int unsigned armax;
    int unsigned inc_sh;
    int unsigned dec_sh;
    int unsigned avg_sh;
  } afd_ctrl_t;

  function automatic afd_ctrl_t experiment_ctrl();
    afd_ctrl_t c;
    c.k = 14;
    c.tupd = 1024;
    c.qmin = 64 * 1024;
    c.qmax = 256 * 1024;
    c.armax = 32'h82_3555;
    c.armin = c.armax / 64;
    c.inc_sh = 5;
    c.dec_sh = 4;
    // each class is sampled every eighth cycle, so the average follows over 8 x 2^5 = 256 cycles
    c.avg_sh = 5;
    return c;
  endfunction

  // Common frame of the experiments: controller settings and profiles are committed before any traffic,
  // the flows run for a number of windows, and throughput is the departure of admitted bytes from the
  // egress queue.
  virtual class brc_afd_exp extends brc_afd_test;
    brc_afd_merge_stim merge;
    brc_afd_rng        rng;
    afd_ctrl_t         ctrl;
    int unsigned       windows = 30;
    int unsigned       measured = 10;
    int unsigned       traffic_class = 0;
    longint unsigned   first_window;
    real               traffic_start;
    string             log_dir = ".";
    int                commit_window = -1;
    real               weight_after[];
    // measured span and the figure beside it, windows counted from 0, and the loss events of the
    // heaviest flow that the span must hold to decide the target
    int                span_first = -1;
    int                span_last;
    int                beside_first;
    int                beside_last;
    int unsigned       needed_losses;
    // figures of the run, written to the setup file for the offline cross-check
    real               figures[string];
    brc_afd_trace      trace;

    function new(string test_name);
      super.new(test_name);
      merge = new();
      ctrl = experiment_ctrl();
    endfunction

    virtual function longint unsigned budget();
      return 65_536 + 64'(windows) * (64'd1 << ctrl.k) + 60_000;
    endfunction

    pure virtual function void build_sources();
    pure virtual task run_traffic();

    // profiles and pinned flows of the experiment, after the init sweep
    virtual task install();
    endtask

    virtual task write_profiles();
    endtask

    function bit [31:0] cls_ctrl_word();
      return 32'(ctrl.inc_sh) | (32'(ctrl.dec_sh) << 4) | (32'(ctrl.avg_sh) << 8);
    endfunction

    task write_ctrl();
      int c;
      c = int'(traffic_class);
      write_expect(TB_WIN_CFG, ctrl.k);
      write_expect(TB_TUPD_CFG, ctrl.tupd);
      write_expect(cls_reg(c, TB_CLS_QMIN), ctrl.qmin);
      write_expect(cls_reg(c, TB_CLS_QMAX), ctrl.qmax);
      write_expect(cls_reg(c, TB_CLS_ARMIN), ctrl.armin);
      write_expect(cls_reg(c, TB_CLS_ARMAX), ctrl.armax);
      write_expect(cls_reg(c, TB_CLS_CTRL), cls_ctrl_word());
    endtask

    // a cast inside the index trips Verilator, so the index is computed first
    function longint unsigned window_start(longint unsigned w);
      int i;
      i = int'(first_window + w);
      return env.boundaries[i] + 1;
    endfunction

    function longint unsigned window_end(longint unsigned w);
      int i;
      i = int'(first_window + w + 1);
      return env.boundaries[i] + 1;
    endfunction

    task wait_windows(longint unsigned n);
      wait_window(first_window + n + 1);
    endtask

    // settings, commit, flows, then traffic from the first window of the new generation
    virtual task body();
      string path;
      string trace_path;
      rng = new(seed * 7 + 3);
      void'($value$plusargs("LOGDIR=%s", log_dir));
      path = $sformatf("%s/%s_s%0d", log_dir, name, seed);
      write_placeholder({path, ".json"});
      wait_t0();
      write_ctrl();
      write_profiles();
      write_expect(TB_COMMIT, 1);
      wait_init_done();
      build_sources();
      install();
      while (env.gen == 0) tick();
      first_window = window_index() - 1;
      traffic_start = real'(window_start(0));
      check(real'(env.tcycle) < traffic_start + 64.0, "flows not ready at the commit");
      foreach (merge.sources[i]) begin
        brc_afd_cbr_source cbr;
        brc_afd_aimd_source aimd;
        if ($cast(cbr, merge.sources[i])) cbr.next_at += traffic_start;
        if ($cast(aimd, merge.sources[i])) aimd.paced_at += traffic_start;
      end

      if ($value$plusargs("TRACE=%s", trace_path)) begin
        trace = new(env, merge, traffic_class, trace_path);
        env.observer = trace;
      end
      merge.open_log({path, ".csv"});
      merge.enabled = 1;
      set_stim(merge);
      run_traffic();
      merge.enabled = 0;
      merge.close_log();
      if (merge.shared_verdicts != 0)
        fail($sformatf("%0d verdicts charged to a shared entry; the experiment needs a table entry per flow",
                       merge.shared_verdicts));
      if (merge.foreign_verdicts != 0) fail("verdicts of descriptors that no source sent");
      write_setup({path, ".json"});
    endtask

    // throughput of every source in bytes per cycle over windows [w0, w1]
    function void throughput(longint unsigned w0, longint unsigned w1, ref real x[]);
      real from;
      real to;
      from = real'(window_start(w0));
      to = real'(window_end(w1));
      merge.departed(from, to, x);
      foreach (x[i]) x[i] = x[i] / (to - from);
    endfunction

    function void ideal(bit after_commit, ref real z[]);
      real d[];
      real w[];
      d = new[merge.sources.size()];
      w = new[merge.sources.size()];
      foreach (merge.sources[i]) begin
        d[i] = merge.sources[i].demand;
        w[i] = (after_commit && weight_after.size() != 0) ? weight_after[i] : merge.sources[i].weight;
      end
      maxmin_shares(d, w, LINK_BYTES, z);
    endfunction

    function real efficiency(real x[]);
      real s;
      s = 0.0;
      foreach (x[i]) s += x[i];
      return s / LINK_BYTES;
    endfunction

    function void print_flows(real x[], real z[]);
      $display("EXP %s %-6s %-5s %-16s %7s %9s %9s %9s %7s %8s", name, "flow", "kind", "signature", "weight",
               "offered", "ideal", "measured", "x/z", "drops");
      foreach (x[i]) begin
        brc_afd_source s;
        s = merge.sources[i];
        $display("EXP %s %-6s %-5s %016h %7.2f %9.3f %9.3f %9.3f %7.4f %8.0f", name, s.name, s.kind(), s.sig,
                 (weight_after.size() != 0) ? weight_after[i] : s.weight, s.demand, z[i], x[i], x[i] / z[i],
                 real'(s.dropped_packets));
      end
    endfunction

    // the last measured windows of the run
    function void last_windows(output real jain, output real eff, ref real x[], ref real z[]);
      longint unsigned w1;
      w1 = 64'(windows) - 1;
      throughput(w1 + 1 - 64'(measured), w1, x);
      ideal(commit_window >= 0, z);
      jain = jain_index(x, z);
      eff = efficiency(x);
      figures["jain"] = jain;
      figures["efficiency"] = eff;
      print_flows(x, z);
      $display("EXP %s windows %0d..%0d jain %.4f efficiency %.4f", name, w1 + 2 - 64'(measured), w1 + 1, jain, eff);
    endfunction

    // An interrupted run leaves an empty setup, so that stale results of an earlier run are never read
    // as this run's.
    function void write_placeholder(string path);
      int fd;
      fd = $fopen(path, "w");
      if (fd != 0) begin
        $fdisplay(fd, "{}");
        $fclose(fd);
      end
    endfunction

    // setup for the offline figures: window bounds and flows
    function void write_setup(string path);
      int    fd;
      string key;
      bit    more;
      fd = $fopen(path, "w");
      if (fd == 0) begin
        fail($sformatf("cannot open %s", path));
        return;
      end
      $fdisplay(fd, "{");
      $fdisplay(fd, "  \"test\": \"%s\",", name);
      $fdisplay(fd, "  \"seed\": %0d,", seed);
      $fdisplay(fd, "  \"link\": %.9f,", LINK_BYTES);
      $fdisplay(fd, "  \"measured\": %0d,", measured);
      if (span_first >= 0) begin
        $fdisplay(fd, "  \"span\": [%0d, %0d],", span_first, span_last);
        $fdisplay(fd, "  \"beside\": [%0d, %0d],", beside_first, beside_last);
        $fdisplay(fd, "  \"needed_losses\": %0d,", needed_losses);
      end
      $fdisplay(fd, "  \"commit_window\": %0d,", commit_window);
      $fwrite(fd, "  \"figures\": {");
      more = 0;
      if (figures.first(key) != 0) begin
        do begin
          $fwrite(fd, "%s\"%s\": %.12f", more ? ", " : "", key, figures[key]);
          more = 1;
        end while (figures.next(key) != 0);
      end
      $fdisplay(fd, "},");
      $fwrite(fd, "  \"windows\": [");
      for (longint unsigned w = 0; w < 64'(windows); w++)
        $fwrite(fd, "%s[%0d, %0d]", (w == 0) ? "" : ", ", window_start(w), window_end(w));
      $fdisplay(fd, "],");
      $fdisplay(fd, "  \"flows\": [");
      foreach (merge.sources[i]) begin
        brc_afd_source s;
        s = merge.sources[i];
        $fdisplay(fd, "    {\"name\": \"%s\", \"sig\": \"%016h\", \"class\": %0d, \"kind\": \"%s\", \"demand\": %.9f, \"weight\": %.6f, \"weight_after\": %.6f}%s",
                  s.name, s.sig, s.cls, s.kind(), s.demand, s.weight,
                  (weight_after.size() != 0) ? weight_after[i] : s.weight, (i + 1 == merge.sources.size()) ? "" : ",");
      end
      $fdisplay(fd, "  ]");
      $fdisplay(fd, "}");
      $fclose(fd);
    endfunction

    function real random_phase(real span);
      return span * real'(rng.below(1_000_000)) / 1.0e6;
    endfunction
  endclass

  // section 3.3.1: flow i sends at i times the fair share
  class exp_sixteen extends brc_afd_exp;
    function new();
      super.new("exp_sixteen");
    endfunction

    virtual function void build_sources();
      for (int i = 1; i <= 16; i++) begin
        brc_afd_cbr_source s;
        real rate;
        rate = real'(i) * LINK_BYTES / 16.0;
        s = new($sformatf("cbr%0d", i), rng.next64(), 3'(traffic_class), rate, 1500, random_phase(1500.0 / rate));
        merge.add(s);
      end
    endfunction

    virtual task run_traffic();
      real x[];
      real z[];
      real jain;
      real eff;
      wait_windows(64'(windows));
      last_windows(jain, eff, x, z);
      check(jain >= 0.97, $sformatf("jain index %.4f below 0.97", jain));
      check(eff >= 0.95, $sformatf("efficiency %.4f below 0.95", eff));
    endtask
  endclass

  // section 3.3.2: one line-rate unresponsive flow among fifteen AIMD flows, figures reported only
  class exp_unresponsive extends brc_afd_exp;
    longint unsigned reaction_delay = 4096;

    function new();
      super.new("exp_unresponsive");
    endfunction

    virtual function void build_sources();
      brc_afd_cbr_source cbr;
      cbr = new("udp", rng.next64(), 3'(traffic_class), LINK_BYTES, 1500, random_phase(23.0));
      merge.add(cbr);
      for (int i = 1; i <= 15; i++) begin
        brc_afd_aimd_source s;
        s = new($sformatf("aimd%0d", i), rng.next64(), 3'(traffic_class), 1000, reaction_delay, 10,
                random_phase(1000.0));
        merge.add(s);
      end
    endfunction

    virtual task run_traffic();
      real x[];
      real z[];
      real jain;
      real eff;
      wait_windows(64'(windows));
      last_windows(jain, eff, x, z);
      $display("EXP %s unresponsive share %.4f of its fair share", name, x[0] / z[0]);
      foreach (merge.sources[i]) begin
        brc_afd_aimd_source a;
        if ($cast(a, merge.sources[i]))
          $display("EXP %s %s cuts %0d cwnd %.0f..%.0f bytes", name, a.name, a.cuts,
                   (a.cuts == 0) ? 0.0 : a.cwnd_min, a.cwnd_max);
      end
    endtask
  endclass

  // Section 3.3.3: five flows weighted 1:2:3:4:5, each offering twice its weighted share. Small packets
  // keep the sampling error of random dropping over ten windows (1.3% for the weight-1 flow) well inside
  // the 5% tolerance. The line variant sends 1500-byte packets at the line rate from every flow, where
  // that error is 14.0% per window, so it measures 200 windows.
  class exp_weighted extends brc_afd_exp;
    bit line;

    function new(string name = "exp_weighted", bit line = 0);
      super.new(name);
      this.line = line;
      if (line) begin
        windows = 220;
        span_first = 20;
        span_last = 219;
        beside_first = 210;
        beside_last = 219;
      end
    endfunction

    virtual task write_profiles();
      for (int p = 1; p <= 5; p++) write_expect(prof_reg(p, 0), 32'(p * 256));
    endtask

    virtual function void build_sources();
      for (int i = 1; i <= 5; i++) begin
        brc_afd_cbr_source s;
        real rate;
        if (line) begin
          rate = LINK_BYTES;
          s = new($sformatf("w%0d", i), rng.next64(), 3'(traffic_class), rate, 1500, random_phase(1500.0 / rate));
        end else begin
          rate = 2.0 * real'(i) * LINK_BYTES / 15.0;
          s = new($sformatf("w%0d", i), rng.next64(), 3'(traffic_class), rate, 256, random_phase(256.0 / rate));
        end
        s.weight = real'(i);
        merge.add(s);
      end
    endfunction

    // flow i pinned with profile i
    virtual task install();
      bit [31:0] status;
      foreach (merge.sources[i]) begin
        command(TB_OP_INSTALL, merge.sources[i].sig, merge.sources[i].cls, 4'(i + 1), 1, 0, status);
        check(status[1] && !status[2], $sformatf("install of %s failed, status 0x%08h", merge.sources[i].name, status));
      end
    endtask

    function real largest_deviation(real x[], real z[]);
      real worst;
      worst = 0.0;
      foreach (x[i]) begin
        real err;
        err = (x[i] > z[i]) ? x[i] / z[i] - 1.0 : 1.0 - x[i] / z[i];
        if (err > worst) worst = err;
      end
      return worst;
    endfunction

    function void check_weighted();
      real x[];
      real z[];
      real jain;
      real eff;
      real worst;
      last_windows(jain, eff, x, z);
      worst = largest_deviation(x, z);
      figures["deviation"] = worst;
      $display("EXP %s largest deviation from the weighted share %.4f", name, worst);
      check(worst <= 0.05, $sformatf("a flow is %.2f%% from its weighted share, above 5%%", worst * 100.0));
    endfunction

    function int lightest();
      int k;
      k = 0;
      foreach (merge.sources[i]) if (merge.sources[i].weight < merge.sources[k].weight) k = i;
      return k;
    endfunction

    function int heaviest();
      int k;
      k = 0;
      foreach (merge.sources[i]) if (merge.sources[i].weight > merge.sources[k].weight) k = i;
      return k;
    endfunction

    // standard deviation of the lightest flow's mean throughput over its share, from ten equal batches
    function real batch_spread(bit after);
      real z[];
      real bytes[];
      real ratio[10];
      real from;
      real step;
      real mean;
      real sum;
      int  k;
      k = lightest();
      ideal(after, z);
      from = real'(window_start(64'(span_first)));
      step = (real'(window_end(64'(span_last))) - from) / 10.0;
      mean = 0.0;
      foreach (ratio[b]) begin
        merge.departed(from + real'(b) * step, from + real'(b + 1) * step, bytes);
        ratio[b] = bytes[k] / step / z[k];
        mean += ratio[b] / 10.0;
      end
      sum = 0.0;
      foreach (ratio[b]) sum += (ratio[b] - mean) * (ratio[b] - mean);
      return $sqrt(sum / 9.0 / 10.0);
    endfunction

    virtual function int unsigned losses(int first, int last, int source);
      return 0;
    endfunction

    // the target over the measured span, the figure beside it, and whether the span can decide
    function void check_span();
      real x[];
      real z[];
      real worst;
      real beside;
      real spread;
      bit  after;
      after = commit_window >= 0 && span_first >= commit_window;
      throughput(64'(beside_first), 64'(beside_last), x);
      ideal(after, z);
      beside = largest_deviation(x, z);
      throughput(64'(span_first), 64'(span_last), x);
      ideal(after, z);
      print_flows(x, z);
      worst = largest_deviation(x, z);
      spread = batch_spread(after);
      figures["jain"] = jain_index(x, z);
      figures["efficiency"] = efficiency(x);
      figures["deviation"] = worst;
      figures["deviation_beside"] = beside;
      figures["batch_sd"] = spread;
      $display("EXP %s windows %0d..%0d jain %.4f efficiency %.4f largest deviation from the weighted share %.4f",
               name, span_first + 1, span_last + 1, figures["jain"], figures["efficiency"], worst);
      $display("EXP %s beside: windows %0d..%0d largest deviation %.4f; batch standard deviation of %s %.4f",
               name, beside_first + 1, beside_last + 1, beside, merge.sources[lightest()].name, spread);
      if (needed_losses != 0) begin
        int unsigned n;
        n = losses(span_first, span_last, heaviest());
        figures["losses"] = real'(n);
        $display("EXP %s loss events of %s in the span %0d, %0d needed", name, merge.sources[heaviest()].name, n,
                 needed_losses);
        if (n < needed_losses)
          fail($sformatf("the span holds %0d loss events of %s, fewer than the %0d it needs to decide the target",
                         n, merge.sources[heaviest()].name, needed_losses));
      end
      check(worst <= 0.05, $sformatf("a flow is %.2f%% from its weighted share, above 5%%", worst * 100.0));
    endfunction

    virtual task run_traffic();
      wait_windows(64'(windows));
      if (span_first >= 0) check_span();
      else check_weighted();
    endtask
  endclass

  // Section 3.3.3 with the paper's responsive sources: the five weighted flows are AIMD senders. Each
  // starts with its weighted share of the bandwidth-delay product, because additive increase would take
  // hundreds of windows to move the weight-5 flow from an equal start to its share. The sources keep 0.98
  // of their window on a loss event and add eight segments per round trip.
  class exp_weighted_aimd extends exp_weighted;
    int unsigned     segment = 256;
    longint unsigned reaction_delay = 16384;
    real             segments_per_round_trip = 8.0;
    real             kept_on_loss = 0.98;
    // bytes beyond the bandwidth-delay product in the starting windows
    real             start_extra;
    // fair share of the class at the end of every window, in bytes per cycle
    real             ar_trace[$];
    // loss events of every source by the end of every window
    int unsigned     cut_trace[$];

    function new(string name = "exp_weighted_aimd");
      super.new(name);
      windows = 60;
    endfunction

    virtual function void tune(brc_afd_aimd_source s);
      s.increase = segments_per_round_trip;
      s.backoff = kept_on_loss;
    endfunction

    // the starting window leaves out the queue, so the queue fills from empty
    virtual function void build_sources();
      for (int i = 1; i <= 5; i++) begin
        brc_afd_aimd_source s;
        int unsigned        start_segments;
        start_segments = int'(real'(i) * (LINK_BYTES * real'(reaction_delay) + start_extra) / (15.0 * real'(segment)));
        s = new($sformatf("w%0d", i), rng.next64(), 3'(traffic_class), segment, reaction_delay, start_segments,
                random_phase(real'(segment)));
        tune(s);
        s.weight = real'(i);
        merge.add(s);
        if (i == 1)
          $display("EXP %s sources: segment %0d bytes, reaction delay %0d cycles, %.2f of the window kept on a loss, %.0f segments added per round trip",
                   name, s.mss, s.delay, s.backoff, s.increase);
      end
    endfunction

    task follow_windows(int unsigned n);
      for (int unsigned w = 32'(ar_trace.size()); w < n; w++) begin
        wait_windows(64'(w) + 1);
        ar_trace.push_back(real'(env.model.get_ar(traffic_class)) / (8.0 * 16384.0));
        foreach (merge.sources[i]) begin
          brc_afd_aimd_source a;
          cut_trace.push_back($cast(a, merge.sources[i]) ? a.cuts : 0);
        end
      end
    endtask

    virtual function int unsigned losses(int first, int last, int source);
      int n;
      n = merge.sources.size();
      return cut_trace[last*n+source] - ((first == 0) ? 0 : cut_trace[(first-1)*n+source]);
    endfunction

    // throughput of every flow over its share in each window, and AR over the share of weight 1
    function void print_windows();
      real x[];
      real z[];
      string row;
      $display("EXP %s %-7s %-6s %8s %7s  %s", name, "window", "after", "length", "AR/z1", "x/z of every flow");
      for (int w = 0; w < int'(windows); w++) begin
        bit after;
        after = commit_window >= 0 && w >= commit_window;
        throughput(64'(w), 64'(w), x);
        ideal(after, z);
        row = "";
        foreach (x[i]) row = {row, $sformatf(" %7.4f", x[i] / z[i])};
        $display("EXP %s %-7d %-6d %8d %7.4f %s", name, w + 1, after ? w + 1 - commit_window : 0,
                 window_end(64'(w)) - window_start(64'(w)), ar_trace[w] / (z[0] / (after ? weight_after[0] : 1.0)),
                 row);
      end
    endfunction

    function void print_sources();
      foreach (merge.sources[i]) begin
        brc_afd_aimd_source a;
        if ($cast(a, merge.sources[i]))
          $display("EXP %s %s cuts %0d cwnd %.0f..%.0f bytes", name, a.name, a.cuts,
                   (a.cuts == 0) ? 0.0 : a.cwnd_min, a.cwnd_max);
      end
    endfunction

    virtual task run_traffic();
      follow_windows(windows);
      print_windows();
      print_sources();
      check_weighted();
    endtask
  endclass

  // The weighted AIMD flows with the testbench's default source, which halves its window once per loss
  // event and adds one segment per round trip. A 1,500-byte segment and a reaction delay of 2,048 cycles
  // give round trips of about 3,000 to 6,000 cycles with the queue between QMIN and QMAX. The span of 220
  // windows holds ten halving cycles of the weight-5 flow at the longer round trip.
  class exp_weighted_halving extends exp_weighted_aimd;
    function new(string name = "exp_weighted_halving");
      super.new(name);
      segment = 1500;
      reaction_delay = 2048;
      windows = 260;
      span_first = 40;
      span_last = 259;
      beside_first = 250;
      beside_last = 259;
      needed_losses = 10;
    endfunction

    virtual function void tune(brc_afd_aimd_source s);
    endfunction

    virtual task run_traffic();
      follow_windows(windows);
      print_windows();
      print_sources();
      check_span();
    endtask
  endclass

  // The third experiment of the paper at its proportions: QMAX and QMIN are 2.097 and 0.131 windows of
  // bytes at the line rate, the reaction delay is half a window, and 600 windows stand for its 30 s. The
  // sources have no slow start, so their starting windows also hold QMAX.
  class exp_weighted_paper extends exp_weighted_halving;
    function new();
      super.new("exp_weighted_paper");
      reaction_delay = 8192;
      windows = 600;
      span_first = 100;
      span_last = 599;
      beside_first = 590;
      beside_last = 599;
      needed_losses = 3;
      ctrl.qmin = 139_810;
      ctrl.qmax = 2_236_962;
      start_extra = real'(ctrl.qmax);
    endfunction
  endclass

  // The halving flows under a commit that raises T_w from 2^14 to 2^20 after 40 windows. The eighth window
  // of 2^20 after the commit decides, and it holds three weight-5 halving cycles at the longer round trip.
  class exp_weighted_halving_commit extends exp_weighted_halving;
    int unsigned old_windows = 40;
    int unsigned new_windows = 8;
    int unsigned k_after = 20;

    function new();
      super.new("exp_weighted_halving_commit");
      windows = old_windows + new_windows;
      span_first = int'(windows) - 1;
      span_last = int'(windows) - 1;
      beside_first = int'(old_windows);
      beside_last = int'(windows) - 1;
      needed_losses = 3;
    endfunction

    virtual function longint unsigned budget();
      return 65_536 + 64'(old_windows) * (64'd1 << ctrl.k) + 64'(new_windows) * (64'd1 << k_after) + 60_000;
    endfunction

    virtual function void build_sources();
      super.build_sources();
      weight_after = new[5];
      foreach (weight_after[i]) weight_after[i] = real'(i + 1);
    endfunction

    virtual task run_traffic();
      real x[];
      real z[];

      // commit requested early in the last old window, carried out at its boundary
      follow_windows(old_windows - 1);
      wait_cycles(4000);
      set_window(k_after);
      write_expect(TB_COMMIT, 1);
      follow_windows(old_windows);
      check(env.win_k == k_after, "commit not carried out at the expected boundary");
      commit_window = int'(old_windows);
      follow_windows(windows);
      print_windows();
      print_sources();
      for (int w = commit_window; w < int'(windows); w++) begin
        throughput(64'(w), 64'(w), x);
        ideal(1, z);
        $display("EXP %s window %0d after the commit: largest deviation %.4f", name, w + 1 - commit_window,
                 largest_deviation(x, z));
      end
      check_span();
    endtask
  endclass

  // The weighted AIMD load under a commit that lowers the weight of flow 5 to 4 and raises T_w to 2^15.
  // The fairness index against the new shares must be 0.97 or above in every window from the eighth
  // after the commit on, and every flow within 5% of its new share over the last ten windows.
  class exp_weighted_aimd_commit extends exp_weighted_aimd;
    int unsigned old_windows = 50;
    int unsigned new_windows = 18;
    int unsigned k_after = 15;

    function new();
      super.new("exp_weighted_aimd_commit");
      windows = old_windows + new_windows;
    endfunction

    virtual function longint unsigned budget();
      return 65_536 + 64'(old_windows) * (64'd1 << ctrl.k) + 64'(new_windows) * (64'd1 << k_after) + 60_000;
    endfunction

    virtual function void build_sources();
      super.build_sources();
      weight_after = new[5];
      foreach (weight_after[i]) weight_after[i] = (i == 4) ? 4.0 : real'(i + 1);
    endfunction

    virtual task run_traffic();
      real x[];
      real z[];
      int  back;

      // commit requested late in the last old window, carried out at its boundary
      follow_windows(old_windows - 1);
      wait_cycles(4000);
      set_window(k_after);
      write_expect(prof_reg(5, 0), 32'h400);
      write_expect(TB_COMMIT, 1);
      follow_windows(old_windows);
      check(env.win_k == k_after, "commit not carried out at the expected boundary");
      commit_window = int'(old_windows);
      follow_windows(windows);
      print_windows();
      print_sources();

      back = -1;
      for (int w = commit_window; w < int'(windows); w++) begin
        throughput(64'(w), 64'(w), x);
        ideal(1, z);
        if (jain_index(x, z) < 0.97) back = -1;
        else if (back < 0) back = w + 1 - commit_window;
      end
      figures["back"] = real'(back);
      if (back < 0) fail("fairness not back to 0.97 by the end of the run");
      else if (back > 8) fail($sformatf("fairness back to 0.97 only in window %0d after the commit, after the eighth", back));
      else $display("EXP %s fairness at 0.97 or above from window %0d after the commit on", name, back);
      check_weighted();
    endtask
  endclass

  // Sixteen-flow load under a commit that raises the weight of flows 9 to 16 to 2 and T_w to 2^15.
  // Fairness against the new weighted shares must hold from the eighth window after the commit.
  class exp_commit extends brc_afd_exp;
    int unsigned old_windows = 14;
    int unsigned new_windows = 10;
    int unsigned k_after = 15;

    function new();
      super.new("exp_commit");
      windows = old_windows + new_windows;
    endfunction

    virtual function longint unsigned budget();
      return 65_536 + 64'(old_windows) * (64'd1 << ctrl.k) + 64'(new_windows) * (64'd1 << k_after) + 60_000;
    endfunction

    virtual task write_profiles();
      write_expect(prof_reg(1, 0), 32'h100);
      write_expect(prof_reg(2, 0), 32'h100);
    endtask

    virtual function void build_sources();
      weight_after = new[16];
      for (int i = 1; i <= 16; i++) begin
        brc_afd_cbr_source s;
        real rate;
        rate = real'(i) * LINK_BYTES / 16.0;
        s = new($sformatf("cbr%0d", i), rng.next64(), 3'(traffic_class), rate, 1500, random_phase(1500.0 / rate));
        weight_after[i-1] = (i > 8) ? 2.0 : 1.0;
        merge.add(s);
      end
    endfunction

    virtual task install();
      bit [31:0] status;
      foreach (merge.sources[i]) begin
        command(TB_OP_INSTALL, merge.sources[i].sig, merge.sources[i].cls, (i < 8) ? 4'd1 : 4'd2, 1, 0, status);
        check(status[1] && !status[2], $sformatf("install of %s failed, status 0x%08h", merge.sources[i].name, status));
      end
    endtask

    virtual task run_traffic();
      real x[];
      real z[];
      real jain;
      real eff;
      int  back;
      bit  old_weights;

      // commit requested late in the last old window, carried out at its boundary
      wait_windows(64'(old_windows) - 1);
      wait_cycles(4000);
      set_window(k_after);
      write_expect(prof_reg(2, 0), 32'h200);
      write_expect(TB_COMMIT, 1);
      wait_windows(64'(old_windows));
      check(env.win_k == k_after, "commit not carried out at the expected boundary");
      commit_window = int'(old_windows);

      wait_windows(64'(windows));
      back = -1;
      $display("EXP %s %-7s %-6s %8s %8s %10s", name, "window", "after", "length", "jain", "efficiency");
      for (int w = 0; w < int'(windows); w++) begin
        old_weights = w < int'(old_windows);
        throughput(64'(w), 64'(w), x);
        ideal(!old_weights, z);
        jain = jain_index(x, z);
        eff = efficiency(x);
        $display("EXP %s %-7d %-6d %8d %8.4f %10.4f", name, w + 1, old_weights ? 0 : w + 1 - int'(old_windows),
                 window_end(64'(w)) - window_start(64'(w)), jain, eff);
        if (!old_weights) begin
          if (jain < 0.97) back = -1;
          else if (back < 0) back = w + 1 - int'(old_windows);
        end
      end
      throughput(64'(old_windows), 64'(windows) - 1, x);
      ideal(1, z);
      print_flows(x, z);

      figures["back"] = real'(back);
      if (back < 0) fail("fairness not back to 0.97 by the end of the run");
      else if (back > 8) fail($sformatf("fairness back to 0.97 only in window %0d after the commit, after the eighth", back));
      else $display("EXP %s fairness at 0.97 or above from window %0d after the commit on", name, back);
    endtask
  endclass

  function automatic brc_afd_test create_test(string name);
    exp_sixteen              t_sixteen;
    exp_unresponsive         t_unresponsive;
    exp_weighted             t_weighted;
    exp_commit               t_commit;
    exp_weighted_aimd        t_weighted_aimd;
    exp_weighted_aimd_commit t_weighted_aimd_commit;
    exp_weighted_halving     t_weighted_halving;
    exp_weighted_paper       t_weighted_paper;
    exp_weighted_halving_commit t_weighted_halving_commit;
    case (name)
      "exp_sixteen": begin
        t_sixteen = new();
        return t_sixteen;
      end
      "exp_unresponsive": begin
        t_unresponsive = new();
        return t_unresponsive;
      end
      "exp_weighted": begin
        t_weighted = new();
        return t_weighted;
      end
      "exp_weighted_line": begin
        t_weighted = new("exp_weighted_line", 1);
        return t_weighted;
      end
      "exp_commit": begin
        t_commit = new();
        return t_commit;
      end
      "exp_weighted_aimd": begin
        t_weighted_aimd = new();
        return t_weighted_aimd;
      end
      "exp_weighted_aimd_commit": begin
        t_weighted_aimd_commit = new();
        return t_weighted_aimd_commit;
      end
      "exp_weighted_halving": begin
        t_weighted_halving = new();
        return t_weighted_halving;
      end
      "exp_weighted_paper": begin
        t_weighted_paper = new();
        return t_weighted_paper;
      end
      "exp_weighted_halving_commit": begin
        t_weighted_halving_commit = new();
        return t_weighted_halving_commit;
      end
      default: return null;
    endcase
  endfunction
endpackage
