package brc_afd_model_pkg;

  // the class holds whole-word indices and result fields that a testbench need not read
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  typedef struct {
    bit        admit;
    bit        shared;
    bit [13:0] flow;
    bit [2:0]  cls;
    bit [7:0]  gen;
    longint unsigned accept_cycle;
    bit [63:0] sig;
    bit [13:0] len;
    bit [27:0] r, c;
    bit [27:0] aprev, acur;
    bit hold;
    bit [15:0] u;
  } brc_afd_verdict_t;

  localparam int unsigned AFD_M_SETS = 4096;
  localparam int unsigned AFD_M_WAYS = 4;
  localparam int unsigned AFD_M_FLOWS = AFD_M_SETS * AFD_M_WAYS;
  localparam longint unsigned AFD_M_LATENCY = 13;
  localparam longint unsigned AFD_M_SLOT_WAIT = 32;
  localparam longint unsigned AFD_M_INIT_DELAY = 16;
  localparam longint unsigned AFD_M_INIT_VISITS = 4096 + 8;
  localparam longint unsigned AFD_M_CNT_MAX = 64'hfff_ffff;
  localparam int unsigned AFD_M_SCRUB_VISITS = 4096 + 8;
  localparam longint unsigned AFD_M_SCRUB_FORCE = 4;

  // hash

  function automatic bit [31:0] afd_rotl(bit [31:0] x, int unsigned n);
    return (x << n) | (x >> (32 - n));
  endfunction

  function automatic bit [31:0] afd_mix(bit [31:0] x);
    return x ^ afd_rotl(x, 7) ^ afd_rotl(x, 19) ^ (afd_rotl(x, 3) & afd_rotl(x, 13));
  endfunction

  function automatic void afd_hash(bit [63:0] sig, bit [63:0] key, output bit [11:0] set,
                                   output bit [51:0] tag);
    bit [31:0] r1;
    bit [31:0] r2;
    r1  = sig[63:32] ^ afd_mix(sig[31:0] + key[31:0]);
    r2  = sig[31:0] ^ afd_mix(r1 + key[63:32]);
    set = r2[11:0] ^ r2[23:12] ^ r1[31:20];
    tag = {r1, r2[31:12]};
  endfunction

  // signature that the key maps to the given set and tag
  function automatic bit [63:0] afd_sig_for(bit [63:0] key, bit [11:0] set, bit [51:0] tag);
    bit [31:0] r1;
    bit [31:0] r2;
    bit [31:0] right;
    bit [31:0] left;
    r1    = tag[51:20];
    r2    = {tag[19:0], set ^ tag[11:0] ^ tag[51:40]};
    right = r2 ^ afd_mix(r1 + key[63:32]);
    left  = r1 ^ afd_mix(right + key[31:0]);
    return {left, right};
  endfunction

  // lfsr

  function automatic bit [30:0] afd_lfsr_step1(bit [30:0] s);
    return {s[29:0], s[30] ^ s[27] ^ s[25] ^ s[23] ^ s[15] ^ s[9] ^ s[8] ^ s[4]};
  endfunction

  function automatic bit [30:0] afd_lfsr_step16(bit [30:0] s);
    for (int i = 0; i < 16; i++) s = afd_lfsr_step1(s);
    return s;
  endfunction

  // rate record rollover with epochs modulo 2^epoch_w
  function automatic void afd_rollover(int unsigned epoch_w, int unsigned e_now, bit [13:0] len,
                                       inout int unsigned epoch, inout bit [27:0] ct,
                                       inout bit [27:0] cprev);
    int unsigned d;
    longint unsigned sum;
    d = (e_now - epoch) & ((1 << epoch_w) - 1);
    if (d == 0) begin
      sum = {36'd0, ct} + {50'd0, len};
      ct  = (sum > AFD_M_CNT_MAX) ? 28'hfff_ffff : sum[27:0];
    end else if (d == 1) begin
      cprev = ct;
      ct    = {14'd0, len};
    end else begin
      cprev = 0;
      ct    = {14'd0, len};
    end
    epoch = e_now & ((1 << epoch_w) - 1);
  endfunction

  // drop rule, returns admit
  function automatic bit afd_drop_rule(bit [15:0] weight, bit [20:0] floor, bit [23:0] ar,
                                       int unsigned kc, int unsigned kp, bit [15:0] u,
                                       bit [27:0] r, bit [27:0] c, output bit [27:0] aprev,
                                       output bit [27:0] acur, output bit hold);
    longint unsigned a14;
    longint unsigned ap;
    longint unsigned ac;
    longint unsigned rr;
    longint unsigned cc;
    longint unsigned factor;
    bit drop_r;
    bit drop_c;
    rr = {36'd0, r};
    cc = {36'd0, c};

    // 2^16 - u takes 17 bits, because u can be zero
    factor = 64'd65536 - {48'd0, u};

    a14 = ({48'd0, weight} * {40'd0, ar}) >> 11;
    if (a14 < {43'd0, floor}) a14 = {43'd0, floor};
    ap = a14 << kp;
    ac = a14 << kc;
    if (ap > AFD_M_CNT_MAX) ap = AFD_M_CNT_MAX;
    if (ac > AFD_M_CNT_MAX) ac = AFD_M_CNT_MAX;

    drop_r = (ap << 16) < rr * factor;
    drop_c = (ac << 16) < cc * factor;
    hold   = (cc > ac) && (weight != 0);
    aprev  = ap[27:0];
    acur   = ac[27:0];
    return !(drop_r || drop_c);
  endfunction

  class brc_afd_model;

    // results for the harness
    brc_afd_verdict_t verdict_q[$];
    bit apb_rsp_err;
    bit [31:0] apb_rsp_rdata;
    bit [31:0] apb_rsp_mask;

    // descriptors accepted where the specification holds desc_ready low
    int unsigned rule_errors;
    bit verbose;

    // parameters
    int unsigned epoch_w;
    int unsigned epoch_mask;
    int unsigned age_max;
    int unsigned scrub_max;
    bit [7:0] age_reset;

    longint unsigned cyc;
    bit in_reset;

    // configuration banks
    bit [4:0] bk_k[2];
    bit [23:0] bk_tupd[2];
    bit [23:0] bk_qmin[2][8];
    bit [23:0] bk_qmax[2][8];
    bit [23:0] bk_armin[2][8];
    bit [23:0] bk_armax[2][8];
    bit [31:0] bk_ctrl[2][8];
    bit [15:0] bk_weight[2][16];
    bit [20:0] bk_floor[2][16];
    int unsigned act;
    bit [7:0] gen;

    // commit
    bit commit_req;
    bit commit_drain;
    longint unsigned commit_b;

    // static registers
    bit [30:0] seed_reg;
    bit [7:0] age_reg;
    bit [3:0] scrub_reg;
    bit [63:0] key_reg;
    bit [63:0] key_work;
    int unsigned age_work;
    bit seed_load;

    bit [30:0] lfsr;

    // window
    int unsigned win_cnt;
    int unsigned epoch_abs;
    int unsigned kc;
    int unsigned kp;

    // fair share
    longint unsigned fs_avg[8];
    bit [191:0] fs_depth;
    bit [23:0] fs_ar[8];
    bit fs_step[8];
    bit fs_held[8];
    bit fs_cur[8];
    bit fs_prev[8];
    int unsigned fs_ucnt;

    // flow table, epochs modulo 2^EPOCH_W as stored
    bit t_valid[AFD_M_FLOWS];
    bit t_pin[AFD_M_FLOWS];
    bit t_mark[AFD_M_FLOWS];
    bit [2:0] t_cls[AFD_M_FLOWS];
    bit [3:0] t_prof[AFD_M_FLOWS];
    bit [51:0] t_tag[AFD_M_FLOWS];
    int unsigned t_epoch[AFD_M_FLOWS];
    bit [27:0] t_ct[AFD_M_FLOWS];
    bit [27:0] t_cprev[AFD_M_FLOWS];

    int unsigned sh_epoch[8];
    bit [27:0] sh_ct[8];
    bit [27:0] sh_cprev[8];

    bit marks[8];

    // init sweep
    bit init_on;
    longint unsigned init_busy_from;
    longint unsigned init_start;
    longint unsigned init_end;
    // a restarted sweep that had begun makes its last visit in the completion cycle of the request
    bit init_cut;
    longint unsigned init_cut_start;
    longint unsigned init_cut_end;

    // flush marker and sweep
    typedef enum int {
      FL_IDLE,
      FL_WAIT,
      FL_SWEEP
    } flush_state_e;
    flush_state_e fl_state;
    bit fl_busy;
    bit fl_done;
    bit mk_wait;
    bit mk_blocked;
    longint unsigned mk_ready;
    bit [2:0] mk_cls;
    bit [2:0] fl_cls;
    longint unsigned fl_marker;
    longint unsigned fl_last;
    int unsigned fl_set;

    // scrub pass
    bit sc_on;
    bit sc_done;
    int unsigned sc_visits;
    int unsigned sc_epoch;
    int unsigned sc_period;
    bit sc_late;
    longint unsigned sc_t0;

    // table command
    bit [31:0] cmd_sig_lo;
    bit [31:0] cmd_sig_hi;
    bit [31:0] cmd_arg;
    bit cmd_busy;
    bit cmd_wait;
    bit cmd_blocked;
    longint unsigned cmd_ready;
    bit [2:0] cmd_op;
    bit [63:0] cmd_sig;
    bit [31:0] cmd_args;

    bit cst_done;
    bit cst_fail;
    bit cst_hit;
    bit [13:0] cst_flow;
    bit [31:0] res_val[5];
    bit [31:0] res_mask[5];

    bit pr_valid;
    longint unsigned pr_cycle;
    bit pr_fail;
    bit pr_hit;
    bit [13:0] pr_flow;
    bit [31:0] pr_val[5];
    bit [31:0] pr_mask[5];

    // statistics
    bit ring_valid[16];
    bit [2:0] ring_cls[16];
    bit ring_admit[16];
    bit ring_hold[16];
    bit [13:0] ring_len[16];
    bit [39:0] cnt_adm_pkt[8];
    bit [47:0] cnt_adm_byte[8];
    bit [39:0] cnt_drp_pkt[8];
    bit [47:0] cnt_drp_byte[8];
    bit [39:0] snap_adm_pkt;
    bit [47:0] snap_adm_byte;
    bit [39:0] snap_drp_pkt;
    bit [47:0] snap_drp_byte;
    bit snap_req;
    longint unsigned snap_at;
    bit [2:0] snap_cls;

    function new(int unsigned epoch_width = 12);
      epoch_w      = epoch_width;
      epoch_mask   = (1 << epoch_w) - 1;
      age_max      = (epoch_w >= 10) ? 255 : ((1 << (epoch_w - 2)) - 1);
      scrub_max    = (epoch_w > 12) ? 11 : (epoch_w - 1);
      age_reset    = (age_max < 16) ? age_max[7:0] : 8'd16;
      verbose      = 1;
      rule_errors  = 0;
      in_reset     = 0;
      reset_state();
    endfunction

    function void reset();
      if (!in_reset) reset_state();
      in_reset = 1;
    endfunction

    local function void bank_defaults(int unsigned b);
      bk_k[b]    = 5'd16;
      bk_tupd[b] = 24'd1024;
      for (int c = 0; c < 8; c++) begin
        bk_qmin[b][c]  = 24'h00_4000;
        bk_qmax[b][c]  = 24'h01_0000;
        bk_armin[b][c] = 24'h00_0040;
        bk_armax[b][c] = 24'h82_3555;
        bk_ctrl[b][c]  = 32'h0000_0644;
      end
      for (int p = 0; p < 16; p++) begin
        bk_weight[b][p] = 16'h0100;
        bk_floor[b][p]  = 21'd0;
      end
    endfunction

    local function void reset_state();
      verdict_q.delete();
      apb_rsp_err       = 0;
      apb_rsp_rdata     = 0;
      apb_rsp_mask      = 0;
      cyc               = 0;

      bank_defaults(0);
      bank_defaults(1);
      act          = 0;
      gen          = 0;
      commit_req   = 0;
      commit_drain = 0;
      commit_b     = 0;

      seed_reg  = 31'h0000_ace1;
      age_reg   = age_reset;
      scrub_reg = scrub_max[3:0];
      key_reg   = 64'h7f4a_7c15_9e37_79b9;
      key_work  = key_reg;
      age_work  = {24'd0, age_reg};
      seed_load = 0;
      lfsr      = seed_reg;

      win_cnt   = 0;
      epoch_abs = 0;
      kc        = {27'd0, bk_k[0]} - 14;
      kp        = kc;

      for (int c = 0; c < 8; c++) begin
        fs_avg[c]   = 0;
        fs_ar[c]    = 24'h82_3555;
        fs_step[c]  = 0;
        fs_held[c]  = 0;
        fs_cur[c]   = 0;
        fs_prev[c]  = 0;
        marks[c]    = 0;
        sh_epoch[c] = 0;
        sh_ct[c]    = 0;
        sh_cprev[c] = 0;
      end
      fs_ucnt  = 0;
      fs_depth = 0;
      clear_table();

      init_on        = 1;
      init_busy_from = 0;
      init_start     = 0;
      init_end       = AFD_M_INIT_VISITS - 1;
      init_cut       = 0;
      init_cut_start = 0;
      init_cut_end   = 0;

      fl_state   = FL_IDLE;
      fl_busy    = 0;
      fl_done    = 0;
      mk_wait    = 0;
      mk_blocked = 0;
      mk_ready   = 0;
      mk_cls     = 0;
      fl_cls     = 0;
      fl_marker  = 0;
      fl_last    = 0;
      fl_set     = 0;

      sc_on     = 0;
      sc_done   = 0;
      sc_visits = 0;
      sc_epoch  = 0;
      sc_period = scrub_max;
      sc_late   = 0;
      sc_t0     = 0;

      cmd_sig_lo  = 0;
      cmd_sig_hi  = 0;
      cmd_arg     = 0;
      cmd_busy    = 0;
      cmd_wait    = 0;
      cmd_blocked = 0;
      cmd_ready   = 0;
      cmd_op      = 0;
      cmd_sig     = 0;
      cmd_args    = 0;
      cst_done    = 0;
      cst_fail    = 0;
      cst_hit     = 0;
      cst_flow    = 0;
      pr_valid    = 0;
      for (int i = 0; i < 5; i++) begin
        res_val[i]  = 0;
        res_mask[i] = '1;
      end

      for (int i = 0; i < 16; i++) ring_valid[i] = 0;
      for (int c = 0; c < 8; c++) begin
        cnt_adm_pkt[c]  = 0;
        cnt_adm_byte[c] = 0;
        cnt_drp_pkt[c]  = 0;
        cnt_drp_byte[c] = 0;
      end
      snap_adm_pkt  = 0;
      snap_adm_byte = 0;
      snap_drp_pkt  = 0;
      snap_drp_byte = 0;
      snap_req      = 0;
    endfunction

    local function void clear_entry(int unsigned idx);
      t_valid[idx] = 0;
      t_pin[idx]   = 0;
      t_mark[idx]  = 0;
      t_cls[idx]   = 0;
      t_prof[idx]  = 0;
      t_tag[idx]   = 0;
      t_epoch[idx] = 0;
      t_ct[idx]    = 0;
      t_cprev[idx] = 0;
    endfunction

    local function void clear_table();
      for (int i = 0; i < AFD_M_FLOWS; i++) clear_entry(i);
    endfunction

    // entry rules

    local function int unsigned stamp_epoch();
      return epoch_abs & epoch_mask;
    endfunction

    local function bit is_stale(int unsigned idx);
      return !t_pin[idx] && ((stamp_epoch() - t_epoch[idx]) & epoch_mask) >= age_work;
    endfunction

    local function bit is_live(int unsigned idx);
      if (!t_valid[idx]) return 0;
      if (t_pin[idx]) return 1;
      if (is_stale(idx)) return 0;
      return t_mark[idx] == marks[t_cls[idx]];
    endfunction

    local function void roll(bit [13:0] len, inout int unsigned epoch, inout bit [27:0] ct,
                             inout bit [27:0] cprev);
      afd_rollover(epoch_w, stamp_epoch(), len, epoch, ct, cprev);
    endfunction

    local function void find_key(bit [11:0] set, bit [51:0] tag, bit [2:0] cls, output int hit,
                                 output int free);
      int unsigned idx;
      hit  = -1;
      free = -1;
      for (int w = 0; w < AFD_M_WAYS; w++) begin
        idx = w * AFD_M_SETS + {20'd0, set};
        if (is_live(idx)) begin
          if (hit < 0 && t_tag[idx] == tag && t_cls[idx] == cls) hit = w;
        end else if (free < 0) begin
          free = w;
        end
      end
    endfunction

    local function void write_entry(int unsigned idx, bit pin, bit [2:0] cls, bit [3:0] prof,
                                    bit [51:0] tag, bit [27:0] ct);
      t_valid[idx] = 1;
      t_pin[idx]   = pin;
      t_mark[idx]  = marks[cls];
      t_cls[idx]   = cls;
      t_prof[idx]  = prof;
      t_tag[idx]   = tag;
      t_epoch[idx] = stamp_epoch();
      t_ct[idx]    = ct;
      t_cprev[idx] = 0;
    endfunction

    // descriptor

    local function void do_desc(bit [63:0] sig, bit [2:0] cls, bit [13:0] len);
      bit [11:0] set;
      bit [51:0] tag;
      int hit;
      int free;
      int unsigned idx;
      bit [3:0] prof;
      brc_afd_verdict_t v;

      afd_hash(sig, key_work, set, tag);
      find_key(set, tag, cls, hit, free);
      v.shared = 0;
      if (hit >= 0) begin
        idx = hit * AFD_M_SETS + {20'd0, set};
        roll(len, t_epoch[idx], t_ct[idx], t_cprev[idx]);
        prof   = t_prof[idx];
        v.flow = idx[13:0];
        v.r    = t_cprev[idx];
        v.c    = t_ct[idx];
      end else if (free >= 0) begin
        idx = free * AFD_M_SETS + {20'd0, set};
        prof = bk_ctrl[act][cls][19:16];
        write_entry(idx, 0, cls, prof, tag, {14'd0, len});
        v.flow = idx[13:0];
        v.r    = 0;
        v.c    = {14'd0, len};
      end else begin
        roll(len, sh_epoch[cls], sh_ct[cls], sh_cprev[cls]);
        prof     = bk_ctrl[act][cls][23:20];
        v.shared = 1;
        v.flow   = {11'd0, cls};
        v.r      = sh_cprev[cls];
        v.c      = sh_ct[cls];
      end

      v.u     = lfsr[15:0];
      v.admit = afd_drop_rule(bk_weight[act][prof], bk_floor[act][prof], fs_ar[cls], kc, kp,
                              v.u, v.r, v.c, v.aprev, v.acur, v.hold);
      v.cls = cls;
      v.gen = gen;
      v.accept_cycle = cyc;
      v.sig = sig;
      v.len = len;
      verdict_q.push_back(v);

      ring_valid[cyc[3:0]] = 1;
      ring_cls[cyc[3:0]]   = cls;
      ring_admit[cyc[3:0]] = v.admit;
      ring_hold[cyc[3:0]]  = v.hold;
      ring_len[cyc[3:0]]   = len;
    endfunction

    // flush marker

    local function void do_marker();
      marks[mk_cls] = !marks[mk_cls];
      sh_epoch[mk_cls] = stamp_epoch();
      sh_ct[mk_cls]    = 0;
      sh_cprev[mk_cls] = 0;
      mk_wait          = 0;
      fl_state         = FL_SWEEP;
      fl_cls           = mk_cls;
      fl_marker        = cyc;
      fl_last          = cyc;
      fl_set           = 0;
    endfunction

    // sweeps

    local function void flush_visit();
      int unsigned idx;
      for (int w = 0; w < AFD_M_WAYS; w++) begin
        idx = w * AFD_M_SETS + fl_set;
        if (t_valid[idx] && t_cls[idx] == fl_cls) begin
          if (t_pin[idx]) t_mark[idx] = marks[fl_cls];
          else if (t_mark[idx] != marks[fl_cls]) begin
            t_valid[idx] = 0;
          end
        end
      end
      fl_last = cyc;
      fl_set++;
      if (fl_set == AFD_M_SETS) begin
        fl_state = FL_IDLE;
        fl_done  = 1;
      end
    endfunction

    local function void scrub_visit();
      int unsigned idx;
      if (sc_visits < AFD_M_SETS) begin
        for (int w = 0; w < AFD_M_WAYS; w++) begin
          idx = w * AFD_M_SETS + sc_visits;
          if (t_valid[idx] && t_pin[idx]) roll(0, t_epoch[idx], t_ct[idx], t_cprev[idx]);
          else if (t_valid[idx] && is_stale(idx)) t_valid[idx] = 0;
        end
      end else begin
        idx = sc_visits - AFD_M_SETS;
        roll(0, sh_epoch[idx], sh_ct[idx], sh_cprev[idx]);
      end
      sc_visits++;
      if (sc_visits == AFD_M_SCRUB_VISITS) sc_done = 1;
    endfunction

    // visit number of the init sweep in cycle t, -1 outside its visits
    local function int init_visit(longint unsigned t);
      if (init_on && t >= init_start && t <= init_end) return int'(t - init_start);
      if (init_cut && t >= init_cut_start && t <= init_cut_end) return int'(t - init_cut_start);
      return -1;
    endfunction

    local function bit init_runs(longint unsigned t);
      return init_visit(t) >= 0;
    endfunction

    local function void init_visit_apply(int visit);
      int unsigned idx;
      if (visit < int'(AFD_M_SETS)) begin
        for (int w = 0; w < AFD_M_WAYS; w++) clear_entry(w * AFD_M_SETS + visit);
      end else begin
        idx = visit - AFD_M_SETS;
        sh_epoch[idx] = stamp_epoch();
        sh_ct[idx]    = 0;
        sh_cprev[idx] = 0;
      end
    endfunction

    // table command

    local function void report_entry(int unsigned idx, bit live);
      int unsigned epoch;
      bit [27:0] ct;
      bit [27:0] cprev;

      pr_val[0]  = t_tag[idx][31:0];
      pr_val[1]  = {12'd0, t_tag[idx][51:32]};
      pr_mask[0] = '1;
      pr_mask[1] = '1;
      pr_val[2]  = 0;
      pr_mask[2] = '1;
      pr_val[2][0] = t_valid[idx];
      pr_val[2][1] = t_pin[idx];
      pr_val[2][2] = t_mark[idx];
      pr_val[2][3] = live;
      pr_val[2][6:4] = t_cls[idx];
      pr_val[2][11:8] = t_prof[idx];

      epoch = t_epoch[idx];
      ct    = t_ct[idx];
      cprev = t_cprev[idx];
      if (live) roll(0, epoch, ct, cprev);
      pr_val[2] |= (epoch & epoch_mask) << 16;
      pr_val[3]  = {4'd0, ct};
      pr_val[4]  = {4'd0, cprev};
      pr_mask[3] = '1;
      pr_mask[4] = '1;
    endfunction

    // result registers after a failed command
    local function void report_undefined();
      for (int i = 0; i < 5; i++) begin
        pr_val[i]  = 0;
        pr_mask[i] = 0;
      end
    endfunction

    local function void do_cmd();
      bit [11:0] set;
      bit [51:0] tag;
      bit [2:0] cls;
      bit [3:0] prof;
      bit pin;
      int hit;
      int free;
      int way;
      int unsigned idx;

      cls  = cmd_args[2:0];
      prof = cmd_args[7:4];
      pin  = cmd_args[8];
      cmd_wait = 0;
      pr_valid = 1;
      pr_cycle = cyc + 9;
      pr_fail  = 0;
      pr_hit   = 0;
      pr_flow  = 0;

      if (cmd_op == 3'd6) begin
        idx     = {18'd0, cmd_args[29:16]};
        pr_flow = idx[13:0];
        pr_hit  = is_live(idx);
        report_entry(idx, pr_hit);
        return;
      end

      afd_hash(cmd_sig, key_work, set, tag);
      find_key(set, tag, cls, hit, free);

      if (cmd_op == 3'd1) begin
        if (hit >= 0) begin
          idx = hit * AFD_M_SETS + {20'd0, set};
          t_prof[idx] = prof;
          if (pin) begin
            t_pin[idx]  = 1;
            t_mark[idx] = marks[cls];
          end
          pr_hit = 1;
        end else begin
          way = free;
          if (way < 0) begin
            for (int w = AFD_M_WAYS - 1; w >= 0; w--) if (!t_pin[w*AFD_M_SETS+{20'd0, set}]) way = w;
          end
          if (way < 0) begin
            pr_fail = 1;
            report_undefined();
            return;
          end
          idx    = way * AFD_M_SETS + {20'd0, set};
          pr_hit = 0;
          write_entry(idx, pin, cls, prof, tag, 0);
        end
        pr_flow = idx[13:0];
        report_entry(idx, 1);
        return;
      end

      if (hit < 0) begin
        pr_fail = 1;
        report_undefined();
        return;
      end
      idx     = hit * AFD_M_SETS + {20'd0, set};
      pr_hit  = 1;
      pr_flow = idx[13:0];
      case (cmd_op)
        3'd2: begin
          if (t_pin[idx]) begin
            roll(0, t_epoch[idx], t_ct[idx], t_cprev[idx]);
            t_pin[idx]  = 0;
            t_mark[idx] = marks[cls];
          end
        end
        3'd3: t_prof[idx] = prof;
        3'd4: t_valid[idx] = 0;
        default: ;
      endcase
      report_entry(idx, is_live(idx));
    endfunction

    // slot rules

    local function bit must_block(longint unsigned t);
      bit cmd_late;
      if (init_on && t >= init_busy_from) return 1;
      if (!init_on && ((mk_wait && mk_blocked) || (cmd_wait && cmd_blocked))) return 1;
      if (mk_wait && !mk_blocked && t >= mk_ready + AFD_M_SLOT_WAIT) return 1;
      if (cmd_wait && !cmd_blocked) begin
        if (t >= cmd_ready + AFD_M_SLOT_WAIT) return 1;
        if (t + 1 >= cmd_ready + AFD_M_SLOT_WAIT && mk_wait && mk_ready < t) return 1;
      end

      // flush sweep, one cycle earlier while a command waits
      cmd_late = cmd_wait && cmd_ready < t;
      if (fl_state == FL_SWEEP && t > fl_marker && t - fl_last + {63'd0, cmd_late} >= AFD_M_SLOT_WAIT)
        return 1;

      return scrub_forces(t);
    endfunction

    local function bit scrub_forces(longint unsigned t);
      return sc_on && sc_late && t > sc_t0 && (t - sc_t0) % AFD_M_SCRUB_FORCE == 0;
    endfunction

    // desc_ready must be low in the next cycle, credits aside
    function bit desc_blocked_next();
      return must_block(cyc);
    endfunction

    // an item waiting from the next cycle is held for a requested or running init sweep
    local function bit init_holds_new_item();
      return init_on && cyc + 1 <= init_end;
    endfunction

    local function bit item_ready(bit waiting, bit blocked, longint unsigned ready);
      return waiting && cyc >= ready && !(blocked && init_on);
    endfunction

    function void step(bit desc_acc, bit [63:0] desc_sig, bit [2:0] desc_class,
                       bit [13:0] desc_len, bit [191:0] q_depth, bit apb_eval, bit apb_write,
                       bit [11:0] apb_addr, bit [31:0] apb_wdata, bit [3:0] apb_strb);
      bit boundary;
      bit commit_now;
      bit update;
      int unsigned next_bank;
      bit blocked;
      int unsigned scrub_p;
      int unsigned scrub_q;

      in_reset = 0;
      blocked  = must_block(cyc);
      scrub_p  = {28'd0, scrub_reg};

      // a pass that runs in this cycle, its last visit included, sets the period of the next start
      scrub_q  = sc_on ? sc_period : scrub_p;

      // command result visible from s+9
      if (pr_valid && cyc == pr_cycle) begin
        pr_valid = 0;
        cmd_busy = 0;
        cst_done = 1;
        cst_fail = pr_fail;
        cst_hit  = pr_hit;
        cst_flow = pr_flow;
        for (int i = 0; i < 5; i++) begin
          res_val[i]  = pr_val[i];
          res_mask[i] = pr_mask[i];
        end
      end

      // init sweep start loads the working key and age limit and ends a flush sweep; no
      // descriptor or command is in flight from here to the first operation after the sweep,
      // so the cycle of the load is free within that span
      if (init_on && cyc == init_start) begin
        key_work = key_reg;
        age_work = {24'd0, age_reg};
        if (fl_state == FL_SWEEP) begin
          fl_state = FL_IDLE;
          fl_done  = 1;
        end
      end

      // a running scrub pass turns late a quarter of its own period after its start
      if (sc_on && !sc_late && ((epoch_abs - sc_epoch) & epoch_mask) >= (1 << (sc_period - 2))) begin
        sc_late = 1;
        sc_t0   = cyc;
      end

      // operation of the cycle
      if (desc_acc) begin
        if (blocked) begin
          rule_errors++;
          if (verbose)
            $display("brc_afd_model: cycle %0d descriptor accepted where desc_ready must be low",
                     cyc);
        end
        do_desc(desc_sig, desc_class, desc_len);
      end else begin
        ring_valid[cyc[3:0]] = 0;
        if (item_ready(mk_wait, mk_blocked, mk_ready)) do_marker();
        else if (item_ready(cmd_wait, cmd_blocked, cmd_ready)) do_cmd();
        else if (init_runs(cyc)) init_visit_apply(init_visit(cyc));
        else if (scrub_forces(cyc)) scrub_visit();
        else if (fl_state == FL_SWEEP) flush_visit();
        else if (sc_on) scrub_visit();
      end

      // a commit requested by this cycle's access waits from the next cycle
      boundary   = (win_cnt == (32'd1 << bk_k[act]) - 1);
      commit_now = commit_req && boundary;

      // register access
      if (apb_eval) apb_access(apb_write, apb_addr, apb_wdata, apb_strb);

      // window and commit
      next_bank = commit_now ? 1 - act : act;
      update    = (fs_ucnt == {8'd0, bk_tupd[act]} - 1);

      fair_share(update, next_bank, q_depth);
      fs_ucnt = (update || commit_now) ? 0 : fs_ucnt + 1;

      // lfsr
      if (seed_load) lfsr = seed_reg;
      else if (desc_acc) lfsr = afd_lfsr_step16(lfsr);
      seed_load = 0;

      if (boundary) begin
        win_cnt = 0;
        epoch_abs++;
        kp = kc;
        if (commit_now) begin
          act          = next_bank;
          gen          = gen + 1;
          commit_req   = 0;
          commit_drain = 1;
          commit_b     = cyc;
        end
        kc = {27'd0, bk_k[act]} - 14;
      end else begin
        win_cnt++;
      end
      if (commit_drain && cyc == commit_b + AFD_M_LATENCY) begin
        copy_bank(act, 1 - act);
        commit_drain = 0;
      end

      // statistics
      if (snap_req && cyc == snap_at) begin
        snap_req      = 0;
        snap_adm_pkt  = cnt_adm_pkt[snap_cls];
        snap_adm_byte = cnt_adm_byte[snap_cls];
        snap_drp_pkt  = cnt_drp_pkt[snap_cls];
        snap_drp_byte = cnt_drp_byte[snap_cls];
      end
      begin
        bit [3:0] slot;
        slot = cyc[3:0] - 4'd12;
        if (cyc >= 12 && ring_valid[slot]) begin
          bit [2:0] c;
          c = ring_cls[slot];
          fs_cur[c] = 1;
          if (ring_hold[slot]) fs_held[c] = 1;
          if (ring_admit[slot]) begin
            cnt_adm_pkt[c]++;
            cnt_adm_byte[c] += {34'd0, ring_len[slot]};
          end else begin
            cnt_drp_pkt[c]++;
            cnt_drp_byte[c] += {34'd0, ring_len[slot]};
          end
          ring_valid[slot] = 0;
        end
      end

      // seen flags move on at the end of a boundary cycle, after this cycle's set
      if (boundary) begin
        for (int c = 0; c < 8; c++) begin
          fs_prev[c] = fs_cur[c];
          fs_cur[c]  = 0;
        end
      end

      // sweep ends, seen in the status from the next cycle
      if (fl_done) begin
        fl_busy = 0;
        fl_done = 0;
      end
      if (sc_done) begin
        sc_on   = 0;
        sc_done = 0;
      end
      if (boundary && (epoch_abs & ((1 << scrub_q) - 1)) == 0) begin
        sc_on     = 1;
        sc_visits = 0;
        sc_epoch  = epoch_abs;
        sc_period = scrub_q;
        sc_late   = 0;
      end

      if (init_cut && cyc >= init_cut_end) init_cut = 0;
      if (init_on && cyc == init_end) init_on = 0;
      cyc++;
    endfunction

    // one class visited per cycle, every class clamped to the limits of the next cycle's bank
    local function void fair_share(bit update, int unsigned next_bank, bit [191:0] q_depth);
      int unsigned visit;
      longint unsigned ar[8];
      longint unsigned a;
      longint unsigned inc;
      longint signed diff;

      visit = int'(cyc % 8);
      for (int c = 0; c < 8; c++) ar[c] = {40'd0, fs_ar[c]};

      if (fs_step[visit]) begin
        a = fs_avg[visit] >> 16;
        if (a >= {40'd0, bk_qmax[act][visit]}) begin
          ar[visit] = ar[visit] - (ar[visit] >> bk_ctrl[act][visit][7:4]);
        end else if (a < {40'd0, bk_qmin[act][visit]} &&
                     (fs_held[visit] || !(fs_cur[visit] || fs_prev[visit]))) begin
          inc = ar[visit] >> bk_ctrl[act][visit][3:0];
          if (inc == 0) inc = 1;
          ar[visit] = ar[visit] + inc;
        end
        fs_step[visit] = 0;
        fs_held[visit] = 0;
      end
      if (update) for (int c = 0; c < 8; c++) fs_step[c] = 1;

      for (int c = 0; c < 8; c++) begin
        if (ar[c] < {40'd0, bk_armin[next_bank][c]}) ar[c] = {40'd0, bk_armin[next_bank][c]};
        if (ar[c] > {40'd0, bk_armax[next_bank][c]}) ar[c] = {40'd0, bk_armax[next_bank][c]};
        fs_ar[c] = ar[c][23:0];
      end

      // q holds the visited class's depth of the cycle before
      diff = signed'({24'd0, fs_depth[24*visit+:24], 16'd0}) - signed'(fs_avg[visit]);
      fs_avg[visit] = unsigned'(signed'(fs_avg[visit]) + (diff >>> bk_ctrl[act][visit][11:8]));
      fs_depth = q_depth;
    endfunction

    local function void copy_bank(int unsigned from, int unsigned to);
      bk_k[to]    = bk_k[from];
      bk_tupd[to] = bk_tupd[from];
      for (int c = 0; c < 8; c++) begin
        bk_qmin[to][c]  = bk_qmin[from][c];
        bk_qmax[to][c]  = bk_qmax[from][c];
        bk_armin[to][c] = bk_armin[from][c];
        bk_armax[to][c] = bk_armax[from][c];
        bk_ctrl[to][c]  = bk_ctrl[from][c];
      end
      for (int p = 0; p < 16; p++) begin
        bk_weight[to][p] = bk_weight[from][p];
        bk_floor[to][p]  = bk_floor[from][p];
      end
    endfunction

    // register file

    local function bit commit_pending_now();
      return commit_req || commit_drain;
    endfunction

    local function void init_request();
      if (!init_on || cyc + 1 > init_end) init_busy_from = cyc + 2;
      if (init_on && init_start <= cyc + 1 && cyc + 1 <= init_end) begin
        init_cut       = 1;
        init_cut_start = init_start;
        init_cut_end   = cyc + 1;
      end
      init_on    = 1;
      init_start = cyc + 1 + AFD_M_INIT_DELAY;
      init_end   = init_start + AFD_M_INIT_VISITS - 1;
    endfunction

    local function void flush_accept(bit [2:0] cls, longint unsigned e, bit blocked);
      fl_busy    = 1;
      fl_state   = FL_WAIT;
      mk_wait    = 1;
      mk_cls     = cls;
      mk_ready   = e + 1;
      mk_blocked = blocked;
    endfunction

    local function void apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
      bit [11:0] a;
      bit err;
      bit mapped;
      bit [31:0] rd;
      bit [31:0] mask;
      bit shadow;
      int unsigned sb;

      a      = {addr[11:2], 2'b00};
      err    = 0;
      mapped = 1;
      rd     = 0;
      mask   = '1;
      shadow = 0;
      sb     = 1 - act;

      if (write && strb != 4'hf) err = 1;

      if (a >= 12'h200 && a < 12'h300) begin
        int unsigned c;
        c = {29'd0, a[7:5]};
        shadow = 1;
        case (a[4:0])
          5'h00: rd = {8'd0, bk_qmin[sb][c]};
          5'h04: rd = {8'd0, bk_qmax[sb][c]};
          5'h08: rd = {8'd0, bk_armin[sb][c]};
          5'h0c: rd = {8'd0, bk_armax[sb][c]};
          5'h10: rd = bk_ctrl[sb][c] & 32'h00ff_0fff;
          default: mapped = 0;
        endcase
        if (mapped && write && !err && !commit_pending_now()) begin
          case (a[4:0])
            5'h00: bk_qmin[sb][c] = wdata[23:0];
            5'h04: bk_qmax[sb][c] = wdata[23:0];
            5'h08: bk_armin[sb][c] = wdata[23:0];
            5'h0c: bk_armax[sb][c] = wdata[23:0];
            default: bk_ctrl[sb][c] = wdata & 32'h00ff_0fff;
          endcase
        end
      end else if (a >= 12'h300 && a < 12'h380) begin
        int unsigned p;
        p = {28'd0, a[6:3]};
        shadow = 1;
        if (a[2] == 0) rd = {16'd0, bk_weight[sb][p]};
        else rd = {11'd0, bk_floor[sb][p]};
        if (write && !err && !commit_pending_now()) begin
          if (a[2] == 0) bk_weight[sb][p] = wdata[15:0];
          else bk_floor[sb][p] = wdata[20:0];
        end
      end else if (a >= 12'h0c0 && a < 12'h0e0) begin
        rd = {8'd0, fs_ar[a[4:2]]};
        if (write) err = 1;
      end else begin
        case (a)
          12'h000: begin
            rd = 32'hafd0_0100;
            if (write) err = 1;
          end
          12'h004: begin
            rd[0] = init_on && cyc >= init_busy_from;
            rd[1] = commit_pending_now();
            rd[2] = cmd_busy;
            rd[3] = fl_busy;
            rd[4] = sc_on;
            rd[15:8] = gen;
            rd |= (epoch_abs & epoch_mask) << 16;
            if (write) err = 1;
          end
          12'h008: begin
            if (write && !err) begin
              if (commit_pending_now()) err = 1;
              else if (wdata[0]) commit_req = 1;
            end
          end
          12'h00c: begin
            if (write && !err) begin
              if (fl_busy) err = 1;
              else flush_accept(wdata[2:0], cyc, init_holds_new_item());
            end
          end
          12'h010: begin
            rd = {1'b0, seed_reg};
            if (write && !err) begin
              if (wdata[30:0] == 0) err = 1;
              else begin
                seed_reg  = wdata[30:0];
                seed_load = 1;
              end
            end
          end
          12'h014: begin
            rd = {24'd0, age_reg};
            if (write && !err) begin
              if (wdata[7:0] < 8'd2 || {24'd0, wdata[7:0]} > age_max) err = 1;
              else begin
                age_reg = wdata[7:0];
                init_request();
              end
            end
          end
          12'h018: begin
            rd = {28'd0, scrub_reg};
            if (write && !err) begin
              if (wdata[3:0] < 4'd4 || {28'd0, wdata[3:0]} > scrub_max) err = 1;
              else scrub_reg = wdata[3:0];
            end
          end
          12'h020: begin
            rd = key_reg[31:0];
            if (write && !err) begin
              key_reg[31:0] = wdata;
              init_request();
            end
          end
          12'h024: begin
            rd = key_reg[63:32];
            if (write && !err) begin
              key_reg[63:32] = wdata;
              init_request();
            end
          end
          12'h040: begin
            if (write && !err) begin
              snap_req = 1;
              snap_at  = cyc + 1;
              snap_cls = wdata[2:0];
            end
          end
          12'h044: rd = snap_adm_pkt[31:0];
          12'h048: rd = {24'd0, snap_adm_pkt[39:32]};
          12'h04c: rd = snap_adm_byte[31:0];
          12'h050: rd = {16'd0, snap_adm_byte[47:32]};
          12'h054: rd = snap_drp_pkt[31:0];
          12'h058: rd = {24'd0, snap_drp_pkt[39:32]};
          12'h05c: rd = snap_drp_byte[31:0];
          12'h060: rd = {16'd0, snap_drp_byte[47:32]};
          12'h080: begin
            rd = cmd_sig_lo;
            if (write && !err) cmd_sig_lo = wdata;
          end
          12'h084: begin
            rd = cmd_sig_hi;
            if (write && !err) cmd_sig_hi = wdata;
          end
          12'h088: begin
            rd = cmd_arg;
            if (write && !err) cmd_arg = wdata & 32'h3fff_01f7;
          end
          12'h08c: begin
            if (write && !err) begin
              if (cmd_busy || wdata[2:0] == 3'd0 || wdata[2:0] == 3'd7) err = 1;
              else begin
                cmd_busy    = 1;
                cst_done    = 0;
                cmd_wait    = 1;
                cmd_ready   = cyc + 1;
                cmd_blocked = init_holds_new_item();
                cmd_op      = wdata[2:0];
                cmd_sig     = {cmd_sig_hi, cmd_sig_lo};
                cmd_args    = cmd_arg;
              end
            end
          end
          12'h090: begin
            rd[0] = cmd_busy;
            rd[1] = cst_done;
            rd[2] = cst_fail;
            rd[3] = cst_hit;
            rd[29:16] = cst_flow;
          end
          12'h094, 12'h098, 12'h09c, 12'h0a0, 12'h0a4: begin
            rd   = res_val[3'((a - 12'h094) >> 2)];
            mask = res_mask[3'((a - 12'h094) >> 2)];
          end
          12'h100: begin
            shadow = 1;
            rd = {27'd0, bk_k[sb]};
            if (write && !err && !commit_pending_now()) begin
              if (wdata[4:0] < 14 || wdata[4:0] > 20) err = 1;
              else bk_k[sb] = wdata[4:0];
            end
          end
          12'h104: begin
            shadow = 1;
            rd = {8'd0, bk_tupd[sb]};
            if (write && !err && !commit_pending_now()) begin
              if (wdata[23:0] < 8) err = 1;
              else bk_tupd[sb] = wdata[23:0];
            end
          end
          default: mapped = 0;
        endcase

        // read-only registers
        if (write && ((a >= 12'h044 && a <= 12'h060) || (a >= 12'h090 && a <= 12'h0a4))) err = 1;
      end

      if (shadow && write && commit_pending_now()) err = 1;
      if (!mapped) err = 1;

      apb_rsp_err = err;
      if (err) begin
        apb_rsp_rdata = 0;
        apb_rsp_mask  = '1;
      end else if (write) begin
        apb_rsp_rdata = 0;
        apb_rsp_mask  = 0;
      end else begin
        apb_rsp_rdata = rd;
        apb_rsp_mask  = mask;
      end
    endfunction

    // queries for tests

    function longint unsigned cycle();
      return cyc;
    endfunction

    function int unsigned current_epoch();
      return epoch_abs & epoch_mask;
    endfunction

    function bit [7:0] generation();
      return gen;
    endfunction

    function bit [23:0] get_ar(int unsigned c);
      return fs_ar[c];
    endfunction

    function bit [30:0] lfsr_state();
      return lfsr;
    endfunction

    function bit held_flag(int unsigned c);
      return fs_held[c];
    endfunction

    function bit seen_flag(int unsigned c);
      return fs_cur[c] || fs_prev[c];
    endfunction

    function bit [63:0] working_key();
      return key_work;
    endfunction

    function bit init_busy();
      return init_on;
    endfunction

    function longint unsigned flush_marker();
      return fl_marker;
    endfunction

    function bit commit_pending();
      return commit_pending_now();
    endfunction

    function bit flow_live(bit [13:0] flow);
      return is_live({18'd0, flow});
    endfunction

    // flow index of a live key, -1 when the key would fall back or insert
    function int find_flow(bit [63:0] sig, bit [2:0] cls);
      bit [11:0] set;
      bit [51:0] tag;
      int hit;
      int free;
      afd_hash(sig, key_work, set, tag);
      find_key(set, tag, cls, hit, free);
      return (hit < 0) ? -1 : hit * AFD_M_SETS + {20'd0, set};
    endfunction

    function void get_entry(bit [13:0] flow, output bit live, output bit pinned,
                            output bit [2:0] cls, output bit [3:0] prof, output bit [51:0] tag,
                            output bit [27:0] ct, output bit [27:0] cprev);
      int unsigned epoch;
      live   = is_live({18'd0, flow});
      pinned = t_pin[flow];
      cls    = t_cls[flow];
      prof   = t_prof[flow];
      tag    = t_tag[flow];
      epoch  = t_epoch[flow];
      ct     = t_ct[flow];
      cprev  = t_cprev[flow];
      if (live) roll(0, epoch, ct, cprev);
    endfunction

    function void get_shared(bit [2:0] cls, output bit [27:0] ct, output bit [27:0] cprev);
      int unsigned epoch;
      epoch = sh_epoch[cls];
      ct    = sh_ct[cls];
      cprev = sh_cprev[cls];
      roll(0, epoch, ct, cprev);
    endfunction

    // signature that the working key maps to the given set and tag
    function bit [63:0] sig_in_set(bit [11:0] set, bit [51:0] tag);
      return afd_sig_for(key_work, set, tag);
    endfunction

  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
