`ifndef AFD_TB_EPOCH_W
`define AFD_TB_EPOCH_W 12
`endif

// the package holds every harness class; default methods ignore some API arguments, and tests set
// the stimulus knobs
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package brc_afd_tb_pkg;
  import brc_afd_model_pkg::*;

  localparam int unsigned TB_EPOCH_W = `AFD_TB_EPOCH_W;

  // port timing
  localparam longint TB_LATENCY = 13;
  localparam longint TB_CREDITS = 32;
  localparam longint TB_INIT_VISITS = 4104;
  localparam longint TB_INIT_DELAY = 16;
  localparam longint TB_SLOT_WAIT = 32;

  // register map
  localparam bit [11:0] TB_ID = 12'h000;
  localparam bit [11:0] TB_STATUS = 12'h004;
  localparam bit [11:0] TB_COMMIT = 12'h008;
  localparam bit [11:0] TB_FLUSH = 12'h00c;
  localparam bit [11:0] TB_LFSR_SEED = 12'h010;
  localparam bit [11:0] TB_AGE_LIMIT = 12'h014;
  localparam bit [11:0] TB_SCRUB_CFG = 12'h018;
  localparam bit [11:0] TB_HASH_KEY_LO = 12'h020;
  localparam bit [11:0] TB_HASH_KEY_HI = 12'h024;
  localparam bit [11:0] TB_SNAP_CTRL = 12'h040;
  localparam bit [11:0] TB_SNAP_BASE = 12'h044;
  localparam bit [11:0] TB_CMD_SIG_LO = 12'h080;
  localparam bit [11:0] TB_CMD_SIG_HI = 12'h084;
  localparam bit [11:0] TB_CMD_ARG = 12'h088;
  localparam bit [11:0] TB_CMD_CTRL = 12'h08c;
  localparam bit [11:0] TB_CMD_STATUS = 12'h090;
  localparam bit [11:0] TB_CMD_RES_TAG_LO = 12'h094;
  localparam bit [11:0] TB_CMD_RES_TAG_HI = 12'h098;
  localparam bit [11:0] TB_CMD_RES_FLAGS = 12'h09c;
  localparam bit [11:0] TB_CMD_RES_CT = 12'h0a0;
  localparam bit [11:0] TB_CMD_RES_CPREV = 12'h0a4;
  localparam bit [11:0] TB_AR_STATUS = 12'h0c0;
  localparam bit [11:0] TB_WIN_CFG = 12'h100;
  localparam bit [11:0] TB_TUPD_CFG = 12'h104;
  localparam bit [11:0] TB_CLS_BASE = 12'h200;
  localparam bit [11:0] TB_CLS_QMIN = 12'h000;
  localparam bit [11:0] TB_CLS_QMAX = 12'h004;
  localparam bit [11:0] TB_CLS_ARMIN = 12'h008;
  localparam bit [11:0] TB_CLS_ARMAX = 12'h00c;
  localparam bit [11:0] TB_CLS_CTRL = 12'h010;
  localparam bit [11:0] TB_PROF_BASE = 12'h300;

  localparam bit [2:0] TB_OP_INSTALL = 3'd1;
  localparam bit [2:0] TB_OP_UNPIN = 3'd2;
  localparam bit [2:0] TB_OP_SETPROF = 3'd3;
  localparam bit [2:0] TB_OP_DELETE = 3'd4;
  localparam bit [2:0] TB_OP_LOOKUP = 3'd5;
  localparam bit [2:0] TB_OP_READ = 3'd6;

  // reset values
  localparam bit [31:0] TB_ID_VALUE = 32'hafd0_0100;
  localparam bit [63:0] TB_KEY_RESET = 64'h7f4a_7c15_9e37_79b9;
  localparam int unsigned TB_AGE_MAX = (TB_EPOCH_W >= 10) ? 255 : ((1 << (TB_EPOCH_W - 2)) - 1);
  localparam int unsigned TB_SCRUB_MAX = (TB_EPOCH_W - 1 > 11) ? 11 : TB_EPOCH_W - 1;
  localparam int unsigned TB_AGE_RESET = (TB_AGE_MAX < 16) ? TB_AGE_MAX : 16;
  localparam bit [23:0] TB_ARMAX_RESET = 24'h82_3555;
  localparam bit [23:0] TB_ARMIN_RESET = 24'h00_0040;

  function automatic bit [11:0] cls_reg(int c, bit [11:0] offset);
    return TB_CLS_BASE + 12'(32 * c) + offset;
  endfunction

  function automatic bit [11:0] prof_reg(int p, bit floor);
    return TB_PROF_BASE + 12'(8 * p) + (floor ? 12'h004 : 12'h000);
  endfunction

  // ports as sampled at the end of a cycle
  typedef struct {
    bit         rst_n;
    bit         desc_valid;
    bit         desc_ready;
    bit [63:0]  desc_sig;
    bit [2:0]   desc_class;
    bit [13:0]  desc_len;
    bit         vrd_valid;
    bit         vrd_ready;
    bit         vrd_admit;
    bit         vrd_shared;
    bit [13:0]  vrd_flow;
    bit [2:0]   vrd_class;
    bit [7:0]   vrd_gen;
    bit [191:0] q_depth;
    bit         apb_psel;
    bit         apb_penable;
    bit         apb_pwrite;
    bit [11:0]  apb_paddr;
    bit [31:0]  apb_pwdata;
    bit [3:0]   apb_pstrb;
    bit [2:0]   apb_pprot;
    bit [31:0]  apb_prdata;
    bit         apb_pready;
    bit         apb_pslverr;
  } afd_ports_t;

  // values driven in the next cycle
  typedef struct {
    bit         rst_n;
    bit         desc_valid;
    bit [63:0]  desc_sig;
    bit [2:0]   desc_class;
    bit [13:0]  desc_len;
    bit         vrd_ready;
    bit [191:0] q_depth;
    bit         apb_psel;
    bit         apb_penable;
    bit         apb_pwrite;
    bit [11:0]  apb_paddr;
    bit [31:0]  apb_pwdata;
    bit [3:0]   apb_pstrb;
    bit [2:0]   apb_pprot;
  } afd_drive_t;

  // splitmix64, so that every component draws from its own seeded stream
  class brc_afd_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h6a09_e667_f3bc_c909;
    endfunction

    function bit [63:0] next64();
      bit [63:0] z;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    // uniform in [0, n)
    function int unsigned below(int unsigned n);
      if (n == 0) return 0;
      return int'(next64() % 64'(n));
    endfunction

    function int unsigned range(int unsigned lo, int unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // keyed hash, written again from the specification to build signatures for a chosen set
  function automatic bit [31:0] tb_rotl(bit [31:0] x, int n);
    return (x << n) | (x >> (32 - n));
  endfunction

  function automatic bit [31:0] tb_mix(bit [31:0] x);
    return x ^ tb_rotl(x, 7) ^ tb_rotl(x, 19) ^ (tb_rotl(x, 3) & tb_rotl(x, 13));
  endfunction

  // inverse of the two Feistel rounds and the set folding: the signature of tag {r1, upper} in set
  function automatic bit [63:0] sig_for_set(bit [63:0] key, bit [11:0] set, bit [31:0] r1,
                                            bit [19:0] upper);
    bit [31:0] r2, right, left;
    r2 = {upper, set ^ upper[11:0] ^ r1[31:20]};
    right = r2 ^ tb_mix(r1 + key[63:32]);
    left = r1 ^ tb_mix(right + key[31:0]);
    return {left, right};
  endfunction

  function automatic bit [11:0] set_of(bit [63:0] key, bit [63:0] sig);
    bit [11:0] set;
    bit [51:0] tag;
    afd_hash(sig, key, set, tag);
    return set;
  endfunction

  // descriptor source
  virtual class brc_afd_stim;
    pure virtual function bit next(longint unsigned cycle, output bit [63:0] sig,
                                   output bit [2:0] cls, output bit [13:0] len);

    virtual function void on_verdict(longint unsigned cycle, bit [63:0] sig, bit [2:0] cls,
                                     bit [13:0] len, bit admit, bit shared, bit [13:0] flow);
    endfunction
  endclass

  class brc_afd_stim_idle extends brc_afd_stim;
    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      sig = '0;
      cls = '0;
      len = '0;
      return 0;
    endfunction
  endclass

  typedef struct {
    bit [63:0] sig;
    bit [2:0]  cls;
    bit [13:0] len;
    int        gap;
  } afd_desc_t;

  // directed list, each item offered after its gap of idle cycles
  class brc_afd_stim_list extends brc_afd_stim;
    afd_desc_t items    [$];
    int        gap_left;
    bit        started;

    function void add(bit [63:0] sig, bit [2:0] cls, bit [13:0] len, int gap = 0);
      afd_desc_t d;
      d.sig = sig;
      d.cls = cls;
      d.len = len;
      d.gap = gap;
      items.push_back(d);
    endfunction

    function bit empty();
      return items.size() == 0;
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      sig = '0;
      cls = '0;
      len = '0;
      if (items.size() == 0) return 0;
      if (!started) begin
        gap_left = items[0].gap;
        started  = 1;
      end
      if (gap_left > 0) begin
        gap_left--;
        return 0;
      end
      sig = items[0].sig;
      cls = items[0].cls;
      len = items[0].len;
      void'(items.pop_front());
      started = 0;
      return 1;
    endfunction
  endclass

  typedef enum {
    POOL_RANDOM,
    POOL_ROUND_ROBIN
  } pool_order_e;

  // flows drawn from a pool, with optional fresh signatures and a load in percent
  class brc_afd_stim_pool extends brc_afd_stim;
    bit          [63:0] sigs            [$];
    bit          [ 2:0] classes         [$];
    pool_order_e        order;
    int unsigned        load                 = 100;
    int unsigned        fresh_percent;
    int unsigned        len_min              = 64;
    int unsigned        len_max              = 1500;
    int unsigned        len_big_percent;
    bit                 enabled              = 1;
    int unsigned        position;
    brc_afd_rng         rng;

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    function void add_flow(bit [63:0] sig, bit [2:0] cls);
      sigs.push_back(sig);
      classes.push_back(cls);
    endfunction

    function void add_random_flows(int n, bit [7:0] class_mask = 8'hff);
      for (int i = 0; i < n; i++) add_flow(rng.next64(), pick_class(class_mask));
    endfunction

    function bit [2:0] pick_class(bit [7:0] class_mask);
      bit [2:0] c;
      do c = 3'(rng.below(8)); while (!class_mask[c]);
      return c;
    endfunction

    function bit [13:0] pick_len();
      if (len_big_percent != 0 && rng.chance(len_big_percent)) return 14'(rng.range(9000, 16383));
      return 14'(rng.range(len_min, len_max));
    endfunction

    virtual function bit next(longint unsigned cycle, output bit [63:0] sig, output bit [2:0] cls,
                              output bit [13:0] len);
      sig = '0;
      cls = '0;
      len = '0;
      if (!enabled || (load < 100 && !rng.chance(load))) return 0;
      if (sigs.size() == 0 || (fresh_percent != 0 && rng.chance(fresh_percent))) begin
        sig = rng.next64();
        cls = 3'(rng.below(8));
      end else begin
        int unsigned i;
        if (order == POOL_ROUND_ROBIN) begin
          i = position;
          position = (position + 1) % sigs.size();
        end else begin
          i = rng.below(sigs.size());
        end
        sig = sigs[i];
        cls = classes[i];
      end
      len = pick_len();
      return 1;
    endfunction
  endclass

  typedef enum {
    RDY_ALWAYS,
    RDY_RANDOM,
    RDY_BURST,
    RDY_NEVER
  } ready_mode_e;

  // verdict sink
  class brc_afd_ready_pattern;
    ready_mode_e mode      = RDY_ALWAYS;
    int unsigned percent   = 50;
    int unsigned on_min    = 1;
    int unsigned on_max    = 40;
    int unsigned off_min   = 1;
    int unsigned off_max   = 60;
    int unsigned run_left;
    bit          level     = 1;
    brc_afd_rng  rng;

    function new(longint unsigned seed);
      rng = new(seed);
    endfunction

    function void set_random(int unsigned ready_percent);
      mode = RDY_RANDOM;
      percent = ready_percent;
    endfunction

    function void set_burst(int unsigned on_lo, int unsigned on_hi, int unsigned off_lo,
                            int unsigned off_hi);
      mode = RDY_BURST;
      on_min = on_lo;
      on_max = on_hi;
      off_min = off_lo;
      off_max = off_hi;
      run_left = 0;
    endfunction

    function bit next();
      case (mode)
        RDY_ALWAYS: return 1;
        RDY_NEVER:  return 0;
        RDY_RANDOM: return rng.chance(percent);
        default: begin
          if (run_left == 0) begin
            level = !level;
            run_left = level ? rng.range(on_min, on_max) : rng.range(off_min, off_max);
          end
          run_left--;
          return level;
        end
      endcase
    endfunction
  endclass

  // egress queue of admitted packets, drained at 25e9 / 384e6 bytes per cycle
  class brc_afd_queue;
    longint unsigned       rate_num           = 3125;
    longint unsigned       rate_den           = 48;
    longint unsigned       credit;
    bit              [2:0] pkt_cls       [$];
    longint unsigned       pkt_bytes     [$];
    longint unsigned       depth         [8];
    longint unsigned       drained_bytes;

    function void push(bit [2:0] cls, bit [13:0] len);
      if (len == 0) return;
      pkt_cls.push_back(cls);
      pkt_bytes.push_back(64'(len));
      depth[cls] += 64'(len);
    endfunction

    function void drain();
      longint unsigned bytes;
      if (pkt_cls.size() == 0) begin
        credit = 0;
        return;
      end
      credit += rate_num;
      bytes = credit / rate_den;
      while (bytes > 0 && pkt_cls.size() > 0) begin
        longint unsigned take;
        take = (pkt_bytes[0] < bytes) ? pkt_bytes[0] : bytes;
        pkt_bytes[0] -= take;
        depth[pkt_cls[0]] -= take;
        bytes -= take;
        credit -= take * rate_den;
        drained_bytes += take;
        if (pkt_bytes[0] == 0) begin
          void'(pkt_cls.pop_front());
          void'(pkt_bytes.pop_front());
        end
      end
      if (pkt_cls.size() == 0) credit = credit % rate_den;
    endfunction

    function bit [23:0] depth_of(int c);
      return (depth[c] > 64'hff_ffff) ? 24'hff_ffff : depth[c][23:0];
    endfunction

    function void clear();
      pkt_cls.delete();
      pkt_bytes.delete();
      foreach (depth[c]) depth[c] = 0;
      credit = 0;
    endfunction
  endclass

  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0]  strb;
    longint    setup_at;
    int        id;
  } apb_req_t;

  typedef struct {
    bit              done;
    bit              err;
    bit [31:0]       rdata;
    longint unsigned complete_cycle;
    bit              exp_err;
  } apb_rsp_t;

  typedef struct {
    bit [63:0]       sig;
    bit [2:0]        cls;
    bit [13:0]       len;
    longint unsigned cycle;
  } afd_acc_t;

  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  // why desc_ready was low under an offer that was then withdrawn or changed
  typedef enum {
    OFFER_RESET,
    OFFER_INIT,
    OFFER_CREDIT,
    OFFER_FORCED,
    OFFER_HELD
  } offer_case_e;

  localparam int OFFER_CASES = 5;

  // per-cycle and per-verdict hook for traces; it must not change the stimulus
  virtual class brc_afd_observer;
    virtual function void on_cycle(longint unsigned cycle);
    endfunction

    virtual function void on_verdict(afd_acc_t d, brc_afd_verdict_t v, bit admit);
    endfunction

    virtual function void finish();
    endfunction
  endclass

  class brc_afd_env;
    brc_afd_model                model;
    brc_afd_stim                 stim;
    brc_afd_queue                queue;
    brc_afd_ready_pattern        sink;
    brc_afd_rng                  rng;
    brc_afd_observer             observer;
    event                        tick_ev;
    string                       test_name             = "none";

    // time
    longint unsigned             cyc;
    longint unsigned             tcycle;
    bit                          in_reset              = 1;
    bit                   [ 2:0] rst_history;
    int unsigned                 rst_hold              = 4;
    int unsigned                 resets;
    longint unsigned             budget                = 2_000_000;

    // window mirror for timing tests
    longint unsigned             win_count;
    int unsigned                 win_k;
    int unsigned                 shadow_k;
    bit                          commit_pending;
    int unsigned                 epoch;
    int unsigned                 gen;
    longint unsigned             boundaries       [$];

    // init sweep windows in which desc_ready is low by rule
    longint                      init_from;
    longint                      init_to;

    // ports of the last cycle, and the drive of the next
    afd_ports_t                  ports;
    afd_drive_t                  drv;
    bit                          q_force          [8];
    bit                   [23:0] q_force_value    [8];
    bit                          desc_pending;
    bit                          desc_offer_on         = 1;

    // offers withdrawn or changed before acceptance, in percent of the cycles with an offer
    int unsigned                 offer_withdraw;
    int unsigned                 offer_change;
    bit                          desc_withheld;
    bit                   [63:0] offer_sig;
    bit                   [ 2:0] offer_cls;
    bit                   [13:0] offer_len;
    brc_afd_rng                  offer_rng;

    // offer of the last cycle that was not taken
    bit                          offer_open;
    bit                   [80:0] offer_seen;
    offer_case_e                 offer_case;

    // apb host
    apb_req_t                    apb_q            [$];
    apb_req_t                    apb_cur;
    apb_state_e                  apb_state;
    apb_rsp_t                    apb_rsp[int];
    int                          apb_next_id;
    bit                          apb_expect_valid;
    bit                          apb_exp_err;
    bit                   [31:0] apb_exp_rdata;
    bit                   [31:0] apb_exp_mask;
    longint                      apb_eval_cycle        = -1;

    // scoreboard
    afd_acc_t                    acc_q            [$];
    bit                          prev_vrd_valid;
    bit                          prev_xfer;
    longint                      last_xfer             = -1000;
    // credits in use for the next cycle's desc_ready
    longint                      credits_prev;
    int unsigned                 errors;
    string                       first_error;
    int unsigned                 max_errors            = 10;

    // counts
    longint                      first_accept          = -1;
    longint unsigned             n_accepted;
    longint unsigned             n_verdicts;
    longint unsigned             n_admit;
    longint unsigned             n_drop;
    longint unsigned             n_shared;
    longint unsigned             n_discarded;
    longint unsigned             n_apb;
    longint unsigned             n_apb_err;
    longint unsigned             n_offer_cycles;
    longint unsigned             n_offer_accepted;
    longint unsigned             n_forced;
    longint unsigned             n_credit_stall;
    longint unsigned             n_latency_13;
    longint unsigned             lat_min               = '1;
    longint unsigned             lat_max;
    longint unsigned             forced_cycles    [$];
    longint unsigned             n_offer_gone     [OFFER_CASES];

    function new(int unsigned epoch_w, longint unsigned seed);
      brc_afd_stim_idle idle;
      model = new(epoch_w);
      queue = new();
      sink = new(seed * 3 + 1);
      rng = new(seed * 5 + 2);
      offer_rng = new(seed * 7 + 3);
      idle = new();
      stim = idle;
      drv.rst_n = 0;
      drv.apb_pstrb = 4'hf;
      mirror_reset();
    endfunction

    function void mirror_reset();
      win_count = 0;
      win_k = 16;
      shadow_k = 16;
      commit_pending = 0;
      epoch = 0;
      gen = 0;
      boundaries.delete();
      init_from = 0;
      init_to   = TB_INIT_VISITS - 1;
    endfunction

    function void error(string message);
      errors++;
      if (errors == 1) first_error = message;
      if (errors <= max_errors) $display("[%0d t=%0d] ERROR %s", cyc, tcycle, message);
    endfunction

    function bit failed();
      return errors != 0;
    endfunction

    function longint unsigned window_length();
      return 64'd1 << win_k;
    endfunction

    // last cycle of the window that holds the next cycle; win_count already counts that cycle
    function longint unsigned next_boundary();
      return tcycle + 1 - win_count + window_length() - 1;
    endfunction

    function void advance_window();
      if (win_count == window_length() - 1) begin
        if (commit_pending) begin
          win_k = shadow_k;
          gen = (gen + 1) % 256;
          commit_pending = 0;
        end
        epoch = (epoch + 1) % (1 << TB_EPOCH_W);
        win_count = 0;
        boundaries.push_back(tcycle);
      end else begin
        win_count++;
      end
    endfunction

    function int apb_post(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb = 4'hf,
                          longint setup_at = -1);
      apb_req_t r;
      r.write = write;
      r.addr = addr;
      r.wdata = wdata;
      r.strb = strb;
      r.setup_at = setup_at;
      r.id = apb_next_id++;
      apb_q.push_back(r);
      apb_rsp[r.id] = '{default: 0};
      return r.id;
    endfunction

    function bit apb_idle();
      return apb_q.size() == 0 && apb_state == APB_IDLE;
    endfunction

    // a completed access updates the window mirror and the init windows
    function void apb_complete(bit err, bit [31:0] rdata);
      apb_rsp_t r;
      r = apb_rsp[apb_cur.id];
      r.done = 1;
      r.err = err;
      r.rdata = rdata;
      r.complete_cycle = tcycle;
      r.exp_err = apb_exp_err;
      apb_rsp[apb_cur.id] = r;
      n_apb++;
      if (err) n_apb_err++;
      if (!err && apb_cur.write) begin
        case ({
          apb_cur.addr[11:2], 2'b00
        })
          TB_WIN_CFG: shadow_k = int'(apb_cur.wdata[4:0]);
          TB_COMMIT: if (apb_cur.wdata[0]) commit_pending = 1;
          TB_HASH_KEY_LO, TB_HASH_KEY_HI, TB_AGE_LIMIT: begin
            if (init_to < longint'(tcycle)) init_from = longint'(tcycle) + 1;
            init_to = longint'(tcycle) + TB_INIT_DELAY + TB_INIT_VISITS - 1;
          end
          default: ;
        endcase
      end
    endfunction

    function bit in_init(longint unsigned t);
      return longint'(t) >= init_from && longint'(t) <= init_to;
    endfunction

    function void check_apb(afd_ports_t p);
      bit eval;
      eval = p.apb_psel && p.apb_penable && !p.apb_pready;

      if (p.apb_pready) begin
        if (apb_state != APB_ACCESS) error("apb_pready outside an access");
        else if (!apb_expect_valid) error("apb_pready without an evaluated access");
        else begin
          if ((p.apb_prdata & apb_exp_mask) != (apb_exp_rdata & apb_exp_mask))
            error($sformatf(
                  "apb %s 0x%03h rdata 0x%08h, model 0x%08h mask 0x%08h",
                  apb_cur.write ? "write" : "read",
                  apb_cur.addr,
                  p.apb_prdata,
                  apb_exp_rdata,
                  apb_exp_mask
                  ));
          if (p.apb_pslverr != apb_exp_err)
            error($sformatf(
                  "apb %s 0x%03h data 0x%08h pslverr %0b, model %0b",
                  apb_cur.write ? "write" : "read",
                  apb_cur.addr,
                  apb_cur.wdata,
                  p.apb_pslverr,
                  apb_exp_err
                  ));
          if (p.apb_pslverr && p.apb_prdata != 0) error("apb_prdata not zero on error");
        end
        apb_complete(p.apb_pslverr, p.apb_prdata);
        apb_expect_valid = 0;
        apb_state = APB_IDLE;
      end else if (apb_expect_valid && longint'(tcycle) == apb_eval_cycle + 1) begin
        error($sformatf(
              "apb access at 0x%03h not completed one cycle after its first access cycle",
              apb_cur.addr
              ));
      end

      if (eval) begin
        if (apb_expect_valid) error("apb access evaluated twice");
        apb_eval_cycle = longint'(tcycle);
      end
    endfunction

    function void take_apb_expectation();
      apb_expect_valid = 1;
      apb_exp_err = model.apb_rsp_err;
      apb_exp_rdata = model.apb_rsp_rdata;
      apb_exp_mask = model.apb_rsp_mask;
    endfunction

    function void check_verdict(afd_ports_t p);
      afd_acc_t         d;
      brc_afd_verdict_t v;
      longint           due;
      longint unsigned  latency;

      if (acc_q.size() == 0) begin
        if (p.vrd_valid) error("vrd_valid with no descriptor outstanding");
        return;
      end

      due = longint'(acc_q[0].cycle) + TB_LATENCY;
      if (last_xfer + 1 > due) due = last_xfer + 1;
      if (p.vrd_valid && (!prev_vrd_valid || prev_xfer)) begin
        if (longint'(tcycle) != due)
          error($sformatf(
                "verdict of the descriptor accepted in %0d offered in %0d, expected %0d",
                acc_q[0].cycle,
                tcycle,
                due
                ));
      end else if (!p.vrd_valid && longint'(tcycle) >= due) begin
        if (longint'(tcycle) == due)
          error($sformatf(
                "verdict of the descriptor accepted in %0d not offered in %0d", acc_q[0].cycle, due
                ));
      end

      if (!(p.vrd_valid && p.vrd_ready)) return;

      d = acc_q.pop_front();
      last_xfer = longint'(tcycle);
      n_verdicts++;
      latency = tcycle - d.cycle;
      if (latency < lat_min) lat_min = latency;
      if (latency > lat_max) lat_max = latency;
      if (latency == TB_LATENCY) n_latency_13++;
      if (p.vrd_admit) n_admit++;
      else n_drop++;
      if (p.vrd_shared) n_shared++;

      if (model.verdict_q.size() == 0) begin
        error($sformatf("verdict of the descriptor accepted in %0d has no model prediction", d.cycle
              ));
      end else begin
        v = model.verdict_q.pop_front();
        if (v.accept_cycle != d.cycle || v.sig != d.sig || v.cls != d.cls || v.len != d.len)
          error($sformatf(
                "model record (cycle %0d sig %h) out of step with the port (cycle %0d sig %h)",
                v.accept_cycle,
                v.sig,
                d.cycle,
                d.sig
                ));
        if (p.vrd_admit != v.admit || p.vrd_shared != v.shared || p.vrd_flow != v.flow || p.vrd_class != v.cls ||
            p.vrd_gen != v.gen)
          error({
                $sformatf(
                    "verdict of sig %h class %0d len %0d accepted in %0d: admit %0b shared %0b flow %0h class %0d gen %0d",
                    d.sig,
                    d.cls,
                    d.len,
                    d.cycle,
                    p.vrd_admit,
                    p.vrd_shared,
                    p.vrd_flow,
                    p.vrd_class,
                    p.vrd_gen
                ),
                $sformatf(
                    ", model admit %0b shared %0b flow %0h class %0d gen %0d (r %0d aprev %0d c %0d acur %0d hold %0b u %0d)",
                    v.admit,
                    v.shared,
                    v.flow,
                    v.cls,
                    v.gen,
                    v.r,
                    v.aprev,
                    v.c,
                    v.acur,
                    v.hold,
                    v.u
                )
                });
        if (!p.vrd_admit && !(v.r > v.aprev || v.c > v.acur))
          error($sformatf(
                "flow %0h dropped within its allotment (r %0d aprev %0d c %0d acur %0d)",
                p.vrd_flow,
                v.r,
                v.aprev,
                v.c,
                v.acur
                ));
        if (v.shared && v.flow != 14'(v.cls))
          error("model shared verdict with a flow other than its class");
        if (observer != null) observer.on_verdict(d, v, p.vrd_admit);
      end

      stim.on_verdict(tcycle, d.sig, d.cls, d.len, p.vrd_admit, p.vrd_shared, p.vrd_flow);
      if (p.vrd_admit) queue.push(d.cls, d.len);
    endfunction

    function void enter_reset();
      if (!in_reset) begin
        n_discarded += 64'(acc_q.size());
        resets++;
      end
      in_reset = 1;
      acc_q.delete();
      apb_expect_valid = 0;
      prev_vrd_valid = 0;
      prev_xfer = 0;
      last_xfer = -1000;
      credits_prev = 0;
      model.reset();
    endfunction

    // called at every rising edge with the ports of the cycle that just ended
    function void tick(afd_ports_t p);
      bit out_of_reset;
      bit acc;
      bit apb_eval;

      ports        = p;
      rst_history  = {rst_history[1:0], p.rst_n};
      out_of_reset = &rst_history;

      // offers that went away untaken, from the ports alone
      if (offer_open && (!p.desc_valid || {p.desc_sig, p.desc_class, p.desc_len} != offer_seen))
        n_offer_gone[offer_case]++;
      if (desc_withheld && p.desc_ready && !p.desc_valid) n_offer_gone[OFFER_HELD]++;
      offer_open = p.desc_valid && !p.desc_ready;
      offer_seen = {p.desc_sig, p.desc_class, p.desc_len};
      offer_case = OFFER_RESET;

      if (!out_of_reset) begin
        enter_reset();
        if (cyc != 0 && (p.desc_ready || p.vrd_valid || p.apb_pready || p.apb_pslverr))
          error("output not low in reset");
        if (apb_state == APB_SETUP) apb_state = APB_ACCESS;
      end else begin
        if (in_reset) begin
          in_reset = 0;
          tcycle = 0;
          first_accept = -1;
          mirror_reset();
        end else begin
          tcycle++;
        end

        acc = p.desc_valid && p.desc_ready;
        apb_eval = p.apb_psel && p.apb_penable && !p.apb_pready;

        check_apb(p);
        if (apb_state == APB_SETUP) apb_state = APB_ACCESS;
        if (p.desc_ready == (model.desc_blocked_next() || credits_prev >= TB_CREDITS))
          error($sformatf("desc_ready %0b, model %0b with %0d credits in use", p.desc_ready,
                          !p.desc_ready, credits_prev));
        model.step(acc, p.desc_sig, p.desc_class, p.desc_len, p.q_depth, apb_eval, p.apb_pwrite,
                   p.apb_paddr, p.apb_pwdata, p.apb_pstrb);
        if (apb_eval) take_apb_expectation();

        if (acc) begin
          afd_acc_t a;
          a.sig   = p.desc_sig;
          a.cls   = p.desc_class;
          a.len   = p.desc_len;
          a.cycle = tcycle;
          acc_q.push_back(a);
          n_accepted++;
          if (first_accept < 0) first_accept = longint'(tcycle);
        end

        // credits and forced slots
        if (credits_prev >= TB_CREDITS && p.desc_ready)
          error($sformatf("desc_ready high with %0d credits in use", credits_prev));
        if (in_init(tcycle)) offer_case = OFFER_INIT;
        else if (credits_prev >= TB_CREDITS) offer_case = OFFER_CREDIT;
        else offer_case = OFFER_FORCED;
        if (p.desc_valid && !in_init(tcycle)) begin
          if (credits_prev >= TB_CREDITS) begin
            n_credit_stall++;
          end else begin
            n_offer_cycles++;
            if (acc) n_offer_accepted++;
          end
        end
        if (!p.desc_ready && !in_init(tcycle) && credits_prev < TB_CREDITS) begin
          n_forced++;
          if (forced_cycles.size() < 100000) forced_cycles.push_back(tcycle);
        end
        if (in_init(tcycle) && p.desc_ready) error("desc_ready high during an init sweep");

        check_verdict(p);
        prev_vrd_valid = p.vrd_valid;
        prev_xfer = p.vrd_valid && p.vrd_ready;
        if (longint'(acc_q.size()) > TB_CREDITS) error("more than 32 verdicts outstanding");

        // a transfer frees its credit one cycle after it
        credits_prev = longint'(acc_q.size()) + longint'(prev_xfer);
        if (credits_prev > TB_CREDITS) error("more than 32 credits in use");

        advance_window();
        if (observer != null) observer.on_cycle(tcycle);
      end

      queue.drain();
      plan_next(p);
      cyc++;
      if (cyc > budget) begin
        error($sformatf("watchdog: cycle budget %0d used up", budget));
        report_and_finish();
      end
      if (errors >= max_errors) report_and_finish();
      ->tick_ev;
    endfunction

    function void plan_next(afd_ports_t p);
      // reset
      if (rst_hold > 0) begin
        drv.rst_n = 0;
        rst_hold--;
      end else begin
        drv.rst_n = 1;
      end

      // descriptor
      if ((!p.desc_valid && !desc_withheld) || (p.desc_valid && p.desc_ready && !in_reset))
        desc_pending = 0;
      if (!desc_pending && desc_offer_on) begin
        bit [63:0] sig;
        bit [ 2:0] cls;
        bit [13:0] len;
        if (stim.next(in_reset ? 0 : tcycle + 1, sig, cls, len)) begin
          desc_pending = 1;
          offer_sig = sig;
          offer_cls = cls;
          offer_len = len;
        end
      end
      desc_withheld = 0;
      if (desc_pending && (offer_withdraw != 0 || offer_change != 0)) churn_offer();
      drv.desc_valid = desc_pending && !desc_withheld;
      if (drv.desc_valid) begin
        drv.desc_sig   = offer_sig;
        drv.desc_class = offer_cls;
        drv.desc_len   = offer_len;
      end else begin
        drv.desc_sig   = rng.next64();
        drv.desc_class = 3'(rng.below(8));
        drv.desc_len   = 14'(rng.below(16384));
      end

      drv.vrd_ready = sink.next();

      // apb: setup, then access until pready
      if (apb_state == APB_IDLE && apb_q.size() > 0) begin
        if (apb_q[0].setup_at < 0 || (!in_reset && apb_q[0].setup_at == longint'(tcycle) + 1)) begin
          apb_cur   = apb_q.pop_front();
          apb_state = APB_SETUP;
        end else if (!in_reset && apb_q[0].setup_at <= longint'(tcycle)) begin
          error($sformatf(
                "timed apb access to 0x%03h missed its setup cycle %0d",
                apb_q[0].addr,
                apb_q[0].setup_at
                ));
          apb_cur   = apb_q.pop_front();
          apb_state = APB_SETUP;
        end
      end
      if (apb_state == APB_IDLE) begin
        drv.apb_psel = 0;
        drv.apb_penable = 0;
        drv.apb_pwrite = rng.chance(50);
        drv.apb_paddr = 12'(rng.below(4096));
        drv.apb_pwdata = 32'(rng.next64());
        drv.apb_pstrb = 4'(rng.below(16));
      end else begin
        drv.apb_psel = 1;
        drv.apb_penable = apb_state == APB_ACCESS;
        drv.apb_pwrite = apb_cur.write;
        drv.apb_paddr = apb_cur.addr;
        drv.apb_pwdata = apb_cur.wdata;
        drv.apb_pstrb = apb_cur.write ? apb_cur.strb : 4'h0;
      end
      drv.apb_pprot = 3'(rng.below(8));

      // queue depth
      for (int c = 0; c < 8; c++)
      drv.q_depth[24*c+:24] = q_force[c] ? q_force_value[c] : queue.depth_of(c);
    endfunction

    // the offer held back for a cycle, or replaced by the next one of the stimulus or by random
    // fields; a replaced offer is gone, as nothing was accepted
    function void churn_offer();
      int unsigned pick;
      bit   [63:0] sig;
      bit   [ 2:0] cls;
      bit   [13:0] len;
      pick = offer_rng.below(100);
      if (pick < offer_withdraw) begin
        desc_withheld = 1;
      end else if (pick < offer_withdraw + offer_change) begin
        if (offer_rng.chance(25) || !stim.next(in_reset ? 0 : tcycle + 1, sig, cls, len)) begin
          sig = offer_rng.next64();
          cls = 3'(offer_rng.below(8));
          len = 14'(offer_rng.below(16384));
        end
        offer_sig = sig;
        offer_cls = cls;
        offer_len = len;
      end
    endfunction

    function void summary();
      real ratio;
      ratio = (n_offer_cycles == 0) ? 1.0 : real'(n_offer_accepted) / real'(n_offer_cycles);
      $display(
          {$sformatf
           ("SUMMARY %s: cycles %0d resets %0d accepted %0d verdicts %0d admit %0d drop %0d shared %0d ",
            test_name, cyc, resets, n_accepted, n_verdicts, n_admit, n_drop, n_shared),
           $sformatf
           ("discarded %0d apb %0d apb_err %0d forced_slots %0d credit_stalls %0d acceptance %.6f ",
            n_discarded, n_apb, n_apb_err, n_forced, n_credit_stall, ratio),
           $sformatf("offers_gone %0d/%0d/%0d/%0d/%0d ", n_offer_gone[OFFER_RESET],
                     n_offer_gone[OFFER_INIT], n_offer_gone[OFFER_CREDIT],
                     n_offer_gone[OFFER_FORCED], n_offer_gone[OFFER_HELD]),
           $sformatf("latency %0d..%0d at_13 %0d errors %0d", (n_verdicts == 0) ? 0 : lat_min,
                     lat_max, n_latency_13, errors)});
    endfunction

    function void report_and_finish();
      if (observer != null) observer.finish();
      if (model.rule_errors != 0)
        error($sformatf("%0d descriptors or flush writes broke the slot rules", model.rule_errors));
      summary();
      if (errors == 0) begin
        $display("TEST %s PASSED", test_name);
        $finish;
      end else begin
        $display("TEST %s FAILED: %s", test_name, first_error);
        $fatal(1, "test failed");
      end
    endfunction
  endclass

  // test base
  virtual class brc_afd_test;
    brc_afd_env       env;
    string            name;
    longint unsigned  seed;
    brc_afd_stim_idle idle;

    function new(string test_name);
      name = test_name;
      idle = new();
    endfunction

    pure virtual task body();

    // cycle budget of the whole run
    virtual function longint unsigned budget();
      return 400_000;
    endfunction

    task run(brc_afd_env test_env, longint unsigned test_seed);
      env = test_env;
      seed = test_seed;
      env.test_name = name;
      env.budget = budget();
      $display("TEST %s seed %0d EPOCH_W %0d", name, seed, TB_EPOCH_W);
      body();
      drain();
      env.report_and_finish();
    endtask

    task tick();
      @(env.tick_ev);
    endtask

    task wait_cycles(longint unsigned n);
      for (longint unsigned i = 0; i < n; i++) @(env.tick_ev);
    endtask

    // returns after the tick of cycle t
    task wait_until(longint unsigned t);
      while (env.in_reset || env.tcycle < t) @(env.tick_ev);
    endtask

    task wait_t0();
      do @(env.tick_ev); while (env.in_reset);
    endtask

    task wait_init_done();
      wait_until(TB_INIT_VISITS);
    endtask

    function void fail(string message);
      env.error(message);
    endfunction

    function void check(bit condition, string message);
      if (!condition) env.error(message);
    endfunction

    function void set_stim(brc_afd_stim s);
      env.stim = s;
    endfunction

    // pool of random flows drawn from the test seed, set as the stimulus
    function brc_afd_stim_pool random_pool(int flows, bit [7:0] class_mask = 8'hff);
      brc_afd_stim_pool pool;
      pool = new(seed);
      pool.add_random_flows(flows, class_mask);
      set_stim(pool);
      return pool;
    endfunction

    task apb_wait(int id, output bit err, output bit [31:0] rdata);
      while (!env.apb_rsp[id].done) @(env.tick_ev);
      err   = env.apb_rsp[id].err;
      rdata = env.apb_rsp[id].rdata;
    endtask

    task apb_write(bit [11:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hf);
      bit [31:0] rdata;
      apb_wait(env.apb_post(1, addr, data, strb), err, rdata);
    endtask

    task apb_read(bit [11:0] addr, output bit [31:0] data, output bit err);
      apb_wait(env.apb_post(0, addr, 0), err, data);
    endtask

    // write that the test expects to succeed or to fail
    task write_expect(bit [11:0] addr, bit [31:0] data, bit exp_err = 0, bit [3:0] strb = 4'hf);
      bit err;
      apb_write(addr, data, err, strb);
      if (err != exp_err)
        fail($sformatf(
             "write 0x%03h data 0x%08h strb %b: pslverr %0b, expected %0b",
             addr,
             data,
             strb,
             err,
             exp_err
             ));
    endtask

    task read_expect(bit [11:0] addr, bit [31:0] exp, bit [31:0] mask = '1, bit exp_err = 0);
      bit        err;
      bit [31:0] data;
      apb_read(addr, data, err);
      if (err != exp_err)
        fail($sformatf("read 0x%03h: pslverr %0b, expected %0b", addr, err, exp_err));
      else if ((data & mask) != (exp & mask))
        fail($sformatf("read 0x%03h: 0x%08h, expected 0x%08h under 0x%08h", addr, data, exp, mask));
    endtask

    task read_reg(bit [11:0] addr, output bit [31:0] data);
      bit err;
      apb_read(addr, data, err);
      if (err) fail($sformatf("read 0x%03h: unexpected pslverr", addr));
    endtask

    // write whose completion cycle is w; returns the request id
    function int post_write_at(longint unsigned w, bit [11:0] addr, bit [31:0] data);
      return env.apb_post(1, addr, data, 4'hf, longint'(w) - 2);
    endfunction

    task write_at(longint unsigned w, bit [11:0] addr, bit [31:0] data, output bit err);
      bit [31:0] rdata;
      apb_wait(post_write_at(w, addr, data), err, rdata);
    endtask

    task reset_pulse(int unsigned cycles);
      env.rst_hold = cycles;
      do @(env.tick_ev); while (!env.in_reset);
    endtask

    // commit the shadow bank and wait for it to become active
    task commit_now();
      int unsigned gen_before;
      gen_before = env.gen;
      write_expect(TB_COMMIT, 1);
      while (env.gen == gen_before) @(env.tick_ev);
      wait_cycles(TB_LATENCY + 2);
    endtask

    task set_window(int unsigned k);
      write_expect(TB_WIN_CFG, k);
    endtask

    // every class queue depth held at one value
    function void force_depths(bit [23:0] value);
      foreach (env.q_force[c]) begin
        env.q_force[c] = 1;
        env.q_force_value[c] = value;
      end
    endfunction

    task wait_flush_done(longint unsigned step = 200);
      bit [31:0] status;
      do begin
        wait_cycles(step);
        read_reg(TB_STATUS, status);
      end while (status[3]);
    endtask

    task command_args(bit [63:0] sig, bit [2:0] cls, bit [3:0] profile = 0, bit pin = 0,
                      bit [13:0] index = 0);
      write_expect(TB_CMD_SIG_LO, sig[31:0]);
      write_expect(TB_CMD_SIG_HI, sig[63:32]);
      write_expect(TB_CMD_ARG, {2'b0, index, 7'b0, pin, profile, 1'b0, cls});
    endtask

    // CMD_STATUS polled until the command is no longer busy
    task wait_command(output bit [31:0] status);
      do read_reg(TB_CMD_STATUS, status); while (status[0]);
    endtask

    task command_results();
      bit [31:0] data;
      for (bit [11:0] a = TB_CMD_RES_TAG_LO; a <= TB_CMD_RES_CPREV; a += 4) read_reg(a, data);
    endtask

    // table command through CMD_* and wait for its result
    task command(bit [2:0] op, bit [63:0] sig, bit [2:0] cls, bit [3:0] profile = 0, bit pin = 0,
                 bit [13:0] index = 0, output bit [31:0] status);
      command_args(sig, cls, profile, pin, index);
      write_expect(TB_CMD_CTRL, {29'b0, op});
      wait_command(status);
    endtask

    // command and its result registers, all checked by the model
    task command_full(bit [2:0] op, bit [63:0] sig, bit [2:0] cls, bit [3:0] profile = 0,
                      bit pin = 0, bit [13:0] index = 0, output bit [31:0] status);
      command(op, sig, cls, profile, pin, index, status);
      command_results();
    endtask

    task drain();
      longint unsigned limit;
      set_stim(idle);
      env.sink.mode = RDY_ALWAYS;
      limit = env.cyc + 300_000;
      while ((env.acc_q.size() != 0 || env.desc_pending || !env.apb_idle() || env.in_reset) && env.cyc < limit)
        @(env.tick_ev);
      wait_cycles(40);
      if (env.acc_q.size() != 0) fail($sformatf("%0d verdicts never delivered", env.acc_q.size()));
      if (env.model.verdict_q.size() != 0)
        fail($sformatf("%0d model predictions without a verdict", env.model.verdict_q.size()));
      if (env.n_verdicts + env.n_discarded != env.n_accepted)
        fail($sformatf(
             "accepted %0d, verdicts %0d, discarded by reset %0d",
             env.n_accepted,
             env.n_verdicts,
             env.n_discarded
             ));
    endtask

    // common start: reset, optional window and update period, init sweep done
    task start(int unsigned k = 0, int unsigned tupd = 0, bit [23:0] fixed_ar = 0);
      wait_t0();
      if (k != 0) set_window(k);
      if (tupd != 0) write_expect(TB_TUPD_CFG, tupd);
      if (fixed_ar != 0) begin
        for (int c = 0; c < 8; c++) begin
          write_expect(cls_reg(c, TB_CLS_ARMIN), 32'(fixed_ar));
          write_expect(cls_reg(c, TB_CLS_ARMAX), 32'(fixed_ar));
        end
      end
      if (k != 0 || tupd != 0 || fixed_ar != 0) write_expect(TB_COMMIT, 1);
      wait_init_done();
    endtask

    // signatures of one set, of distinct tags
    function void sigs_in_set(bit [63:0] key, bit [11:0] set, int n, ref bit [63:0] sigs[$]);
      for (int i = 0; i < n; i++) begin
        bit [63:0] s;
        s = sig_for_set(key, set, 32'(env.rng.next64()), 20'(env.rng.next64()));
        if (set_of(key, s) != set) fail("signature construction disagrees with afd_hash");
        sigs.push_back(s);
      end
    endfunction

    // window index since T0, and waiting for the start of a later one
    function longint unsigned window_index();
      return 64'(env.boundaries.size());
    endfunction

    task wait_window(longint unsigned n);
      while (env.in_reset || window_index() < n) @(env.tick_ev);
    endtask

    function int forced_in(longint unsigned from, longint unsigned to);
      int n;
      foreach (env.forced_cycles[i])
      if (env.forced_cycles[i] >= from && env.forced_cycles[i] <= to) n++;
      return n;
    endfunction

    function void expect_no_forced(string what);
      if (env.n_forced != 0)
        fail($sformatf(
             "%s: %0d cycles with desc_ready low outside init and credit limits (first at %0d)",
             what,
             env.n_forced,
             env.forced_cycles[0]
             ));
    endfunction
  endclass
endpackage
