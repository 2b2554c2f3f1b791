// integer indices and handles are wider than the values they carry
/* verilator lint_off UNUSEDSIGNAL */
module brc_afd_lookup_tb;

  parameter int EPOCH_W = 12;

  /* verilator lint_off UNUSEDPARAM */
  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "brc_afd_lookup_ref.svh"

  localparam int EW = AFD_ENTRY_W;
  localparam int RW = AFD_RATE_W;
  localparam int HOT = 3;
  localparam int POOL = 7;
  localparam int DEPTH = 16;
  localparam int S3_LAG = 2;
  localparam int S8_LAG = 7;
  localparam int MAX_REPORTS = 20;

  // rst_n is asynchronous in the design and a disable condition in the checker
  /* verilator lint_off SYNCASYNCNET */
  logic clk;
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [AFD_OP_W-1:0] sch_op_s1;
  logic [63:0] cfg_hash_key;
  logic [7:0] cfg_age_limit;

  logic lk_s3_valid;
  logic lk_s3_init;
  logic [11:0] lk_s3_set;
  logic [4*EW-1:0] st_s6_row;
  logic [3:0] lk_s8_we;
  logic [11:0] lk_s8_set;
  logic [4*EW-1:0] lk_s8_row;
  logic [AFD_RS_W-1:0] lk_res_s8;
  logic lk_s8_prof_bank;
  logic [3:0] lk_s8_prof;
  logic lk_cres_valid;
  logic lk_cres_fail;
  logic lk_cres_hit;
  logic lk_cres_live;
  logic [13:0] lk_cres_flow;
  logic [EW-1:0] lk_cres_entry;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  brc_afd_lookup #(
      .EPOCH_W(EPOCH_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .sch_op_s1      (sch_op_s1),
      .cfg_hash_key   (cfg_hash_key),
      .cfg_age_limit  (cfg_age_limit),
      .lk_s3_valid    (lk_s3_valid),
      .lk_s3_init     (lk_s3_init),
      .lk_s3_set      (lk_s3_set),
      .st_s6_row      (st_s6_row),
      .lk_s8_we       (lk_s8_we),
      .lk_s8_set      (lk_s8_set),
      .lk_s8_row      (lk_s8_row),
      .lk_res_s8      (lk_res_s8),
      .lk_s8_prof_bank(lk_s8_prof_bank),
      .lk_s8_prof     (lk_s8_prof),
      .lk_cres_valid  (lk_cres_valid),
      .lk_cres_fail   (lk_cres_fail),
      .lk_cres_hit    (lk_cres_hit),
      .lk_cres_live   (lk_cres_live),
      .lk_cres_flow   (lk_cres_flow),
      .lk_cres_entry  (lk_cres_entry)
  );

  brc_afd_lookup_store_bfm #(
      .EW(EW)
  ) u_store (
      .clk        (clk),
      .lk_s3_valid(lk_s3_valid),
      .lk_s3_set  (lk_s3_set),
      .st_s6_row  (st_s6_row),
      .lk_s8_we   (lk_s8_we),
      .lk_s8_set  (lk_s8_set),
      .lk_s8_row  (lk_s8_row)
  );

  // stimulus state
  int unsigned cyc;
  exp_t expq[DEPTH];
  logic [EPOCH_W-1:0] cur_epoch;
  logic [7:0] cur_marks;
  int unsigned age_limit;
  logic [63:0] hkey;
  int unsigned step_rate;
  bit force_step;
  logic [11:0] hot_set[HOT];
  logic [51:0] pool_tag[HOT][POOL];
  logic [2:0] pool_cls[HOT][POOL];
  int unsigned errors;
  int unsigned checked_ops;
  int unsigned age_max;

  function automatic void report(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("[%0t] mismatch: %s", $time, what);
  endfunction

  // operations wait in a queue and one is stamped into S1 every cycle
  op_t pend_op[$];
  bit pend_step[$];
  int unsigned pend_rate[$];

  task automatic issue(op_t o);
    while (pend_op.size() >= 4) @(posedge clk);
    pend_op.push_back(o);
    pend_step.push_back(force_step);
    pend_rate.push_back(step_rate);
    force_step = 1'b0;
  endtask

  // one call site keeps the model inlined only once
  initial
    forever begin
      op_t o;
      exp_t x;
      bit step;
      int unsigned rate;
      @(posedge clk);
      if (rst_n && pend_op.size() != 0) begin
        o = pend_op.pop_front();
        step = pend_step.pop_front();
        rate = pend_rate.pop_front();
      end else begin
        o = blank(AFD_OPK_NONE);
        step = 1'b0;
        rate = step_rate;
      end
      if (step || (rate != 0 && $urandom_range(rate - 1) == 0)) cur_epoch++;
      if (o.kind == AFD_OPK_FLUSH_MARK) cur_marks[o.cls] = ~cur_marks[o.cls];
      o.epoch = cur_epoch;
      o.fmark = cur_marks;
      o.bank = 1'($urandom);
      o.gen = 8'($urandom);
      o.kc = 3'($urandom_range(6));
      o.kp = 3'($urandom_range(6));
      o.dprof = 4'($urandom);
      o.sprof = 4'($urandom);
      o.lfsr = 16'($urandom);
      o.ar = 24'($urandom);
      if (o.kind != AFD_OPK_DESC) o.len = '0;
      sch_op_s1 <= pack_op(o);
      cyc++;
      ref_apply(o, hkey, age_limit, x);
      x.used = x.used && rst_n;
      expq[cyc%DEPTH] = x;
    end

  // wait until every queued op has left the pipeline; the caller then
  // changes state away from the clock edge, clear of the store's last write
  task automatic drain();
    while (pend_op.size() != 0) @(posedge clk);
    repeat (S8_LAG + 2) @(posedge clk);
    @(negedge clk);
  endtask

  function automatic op_t blank(logic [3:0] kind);
    op_t o;
    o = '{default: '0};
    o.kind = kind;
    o.sig = {$urandom, $urandom};
    o.cls = 3'($urandom);
    o.prof = 4'($urandom);
    o.pin = 1'($urandom);
    return o;
  endfunction

  function automatic logic [13:0] rand_len();
    case ($urandom_range(
        5
    ))
      0: return '0;
      1: return 14'h3fff;
      2: return 14'($urandom_range(64, 1500));
      default: return 14'($urandom);
    endcase
  endfunction

  function automatic op_t keyed(logic [3:0] kind, int h, int k);
    op_t o;
    o = blank(kind);
    o.sig = ref_unhash(hot_set[h], pool_tag[h][k], hkey);
    o.cls = pool_cls[h][k];
    if (kind == AFD_OPK_DESC) o.len = rand_len();
    return o;
  endfunction

  function automatic op_t indexed(logic [3:0] kind, logic [11:0] set, logic [1:0] way);
    op_t o;
    o = blank(kind);
    o.sig[13:0] = {way, set};
    return o;
  endfunction

  task automatic idle(int n);
    repeat (n) issue(blank(AFD_OPK_NONE));
  endtask

  task automatic desc(int h, int k);
    issue(keyed(AFD_OPK_DESC, h, k));
  endtask

  // contents
  function automatic way_t rand_way(int h);
    way_t w;
    int   k;
    k = $urandom_range(POOL - 1);
    w.valid = $urandom_range(3) != 0;
    w.pin = $urandom_range(7) == 0;
    w.cls = (h >= 0) ? pool_cls[h][k] : 3'($urandom);
    w.mark = ($urandom_range(4) == 0) ? 1'($urandom) : cur_marks[w.cls];
    w.prof = 4'($urandom);
    w.tag = (h >= 0) ? pool_tag[h][k] : {20'($urandom), $urandom};
    w.epoch = cur_epoch - EPOCH_W'($urandom_range(age_limit + 2));
    w.ct = ($urandom_range(3) == 0) ? CNT_MAX - 28'($urandom_range(20000)) : 28'($urandom);
    w.cprev = 28'($urandom);
    return w;
  endfunction

  function automatic void poke(logic [11:0] s, int i, way_t w);
    ref_tbl[s][i] = w;
    u_store.mem[s][i] = pack_way(w);
  endfunction

  function automatic void new_pool(int h);
    for (int k = 0; k < POOL; k++) begin
      pool_tag[h][k] = {20'($urandom), $urandom};
      pool_cls[h][k] = 3'($urandom_range(3));
      if (k > 0 && $urandom_range(3) == 0) begin
        pool_tag[h][k] = pool_tag[h][k-1];
        pool_cls[h][k] = pool_cls[h][k-1] + 3'd1;
      end
    end
  endfunction

  function automatic void new_hot(bit seed_ways);
    for (int h = 0; h < HOT; h++) begin
      hot_set[h] = 12'($urandom);
      for (int j = 0; j < h; j++) if (hot_set[j] == hot_set[h]) hot_set[h] = hot_set[h] + 12'd1;
      new_pool(h);
      if (seed_ways) for (int i = 0; i < 4; i++) poke(hot_set[h], i, rand_way(h));
    end
  endfunction

  // the working age limit and hash key change only with the pipeline empty
  task automatic set_age(int unsigned a);
    drain();
    age_limit = a;
    cfg_age_limit = 8'(a);
  endtask

  task automatic set_key(logic [63:0] k);
    drain();
    hkey = k;
    cfg_hash_key = k;
  endtask

  function automatic void resync();
    for (int s = 0; s < 4096; s++) begin
      for (int i = 0; i < 4; i++) ref_tbl[s][i] = unpack_way(u_store.mem[s][i]);
    end
    for (int c = 0; c < 8; c++) ref_sh[c] = '{default: '0};
    ref_forget();
  endfunction

  task automatic reset_under_traffic(int n);
    @(negedge clk);
    #1 rst_n = 1'b0;
    for (int i = 0; i < DEPTH; i++) expq[i].used = 0;
    resync();
    cur_marks = '0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // checks against the model
  task automatic check_s3(exp_t x);
    bit want = x.used && x.reads;
    bit init = x.used && x.op.kind == AFD_OPK_INIT_SET;
    if (lk_s3_valid !== want) report($sformatf("S3 valid %b, expected %b", lk_s3_valid, want));
    else if (lk_s3_init !== init) report($sformatf("S3 init %b, expected %b", lk_s3_init, init));
    else if ((want || init) && lk_s3_set !== x.set)
      report($sformatf("S3 set %h, expected %h", lk_s3_set, x.set));
  endtask

  // shared records after the op now at S8
  task automatic check_shared(exp_t x);
    if (!x.used) return;
    for (int c = 0; c < 8; c++) begin
      if (dut.lk_shared_s7[c*RW+:RW] !== x.sh_all[c])
        report($sformatf(
               "shared record %0d is %h after op kind %0d, expected %h",
               c,
               dut.lk_shared_s7[c*RW+:RW],
               x.op.kind,
               x.sh_all[c]
               ));
    end
  endtask

  task automatic check_s8(exp_t x);
    bit desc_op = x.used && x.is_desc;
    bit cmd_op = x.used && x.is_cmd;
    if (x.used) checked_ops++;
    if (!(x.used && x.writes) || x.op.kind == AFD_OPK_LOOKUP || x.op.kind == AFD_OPK_READ) begin
      if (lk_s8_we !== 4'b0000)
        report($sformatf("way write %b for op kind %0d", lk_s8_we, x.op.kind));
    end
    if (x.used && x.writes) begin
      for (int i = 0; i < 4; i++) begin
        if (lk_s8_we[i] === 1'b1) begin
          if (lk_s8_set !== x.set) report($sformatf("write set %h, expected %h", lk_s8_set, x.set));
          if (lk_s8_row[i*EW+:EW] !== x.after[i])
            report($sformatf(
                   "kind %0d set %h way %0d written %h, expected %h",
                   x.op.kind,
                   x.set,
                   i,
                   lk_s8_row[i*EW+:EW],
                   x.after[i]
                   ));
        end else if (x.after[i] !== x.prior[i])
          report($sformatf(
                 "kind %0d set %h way %0d not written, expected %h", x.op.kind, x.set, i, x.after[i]
                 ));
      end
    end
    if (lk_res_s8[AFD_RS_DESC] !== desc_op) report("result word descriptor flag");
    else if (desc_op && lk_res_s8 !== x.res)
      report($sformatf("result word %h, expected %h", lk_res_s8, x.res));
    if (x.used && lk_s8_prof_bank !== x.op.bank)
      report($sformatf("profile bank %b, expected %b", lk_s8_prof_bank, x.op.bank));
    if (desc_op && lk_s8_prof !== x.res[AFD_RS_PROF+:4])
      report($sformatf("profile %h, expected %h", lk_s8_prof, x.res[AFD_RS_PROF+:4]));
    if (lk_cres_valid !== cmd_op) report($sformatf("command result valid %b", lk_cres_valid));
    else if (cmd_op) begin
      // the reported entry of a failed command is not defined
      if ({lk_cres_fail, lk_cres_hit} !== {x.c_fail, x.c_hit} || lk_cres_flow !== x.c_flow
          || (!x.c_fail && (lk_cres_live !== x.c_live || lk_cres_entry !== x.c_entry)))
        report($sformatf(
               "command %0d result fail/hit/live %b%b%b flow %h entry %h, expected %b%b%b %h %h",
               x.op.kind,
               lk_cres_fail,
               lk_cres_hit,
               lk_cres_live,
               lk_cres_flow,
               lk_cres_entry,
               x.c_fail,
               x.c_hit,
               x.c_live,
               x.c_flow,
               x.c_entry
               ));
    end
  endtask

  // the flops hold random values until the first reset
  bit armed;

  initial armed = 1'b0;

  always @(negedge rst_n) armed <= 1'b1;

  always @(negedge clk) begin
    if (armed) begin
      check_s3(expq[(cyc-S3_LAG)%DEPTH]);
      check_s8(expq[(cyc-S8_LAG)%DEPTH]);
      check_shared(expq[(cyc-S8_LAG)%DEPTH]);
    end
  end

  // scenarios
  task automatic same_flow(int n);
    for (int i = 0; i < n; i++) desc(0, 0);
  endtask

  task automatic alternate(int n);
    for (int i = 0; i < n; i++) desc(0, i % 2);
    for (int i = 0; i < n; i++) desc(0, i % 3);
  endtask

  task automatic insert_then_hit(int n);
    for (int i = 0; i < n; i++) begin
      int h = $urandom_range(HOT - 1);
      int k = $urandom_range(POOL - 1);
      pool_tag[h][k] = {20'($urandom), $urandom};
      if ($urandom_range(1) != 0) issue(keyed(AFD_OPK_DELETE, h, (k + 1) % POOL));
      desc(h, k);
      desc(h, k);
      if ($urandom_range(1) != 0) desc(h, k);
      idle($urandom_range(2));
    end
  endtask

  task automatic full_set(int n);
    for (int i = 0; i < n; i++) desc(1, i % 6);
    for (int k = 0; k < POOL; k++) begin
      op_t o = keyed(AFD_OPK_INSTALL, 1, k);
      o.pin = 1'b1;
      issue(o);
      desc(1, k);
    end
    for (int i = 0; i < n; i++) desc(1, $urandom_range(POOL - 1));
    for (int k = 0; k < POOL; k++) begin
      issue(keyed(AFD_OPK_UNPIN, 1, k));
      desc(1, k);
      issue(keyed(AFD_OPK_UNPIN, 1, k));
    end
  endtask

  task automatic delete_evict(int n);
    for (int i = 0; i < n; i++) begin
      int  h = $urandom_range(HOT - 1);
      int  k = $urandom_range(POOL - 1);
      int  j = $urandom_range(POOL - 1);
      op_t o;
      desc(h, k);
      issue(keyed(AFD_OPK_DELETE, h, k));
      desc(h, k);
      desc(h, j);
      o = keyed(AFD_OPK_INSTALL, h, j);
      o.pin = 1'($urandom_range(3) == 0);
      issue(o);
      desc(h, k);
      desc(h, j);
      if ($urandom_range(1) != 0) idle(1);
    end
  endtask

  task automatic flush_classes(int n);
    for (int i = 0; i < n; i++) begin
      int  c = $urandom_range(3);
      op_t m = blank(AFD_OPK_FLUSH_MARK);
      for (int k = 0; k < POOL; k++) desc(2, k);
      m.cls = 3'(c);
      issue(m);
      for (int k = 0; k < POOL; k++) desc(2, k);
      if ($urandom_range(1) != 0) begin
        m.cls = 3'((c + 1) % 4);
        issue(m);
      end
      for (int h = 0; h < HOT; h++) begin
        op_t v = indexed(AFD_OPK_FLUSH_SET, hot_set[h], 2'($urandom));
        v.cls = 3'(c);
        issue(v);
        desc(h, $urandom_range(POOL - 1));
      end
    end
  endtask

  // one flow again after d - 1 ops on other sets, first inserted or hit, then
  // hit twice; the op two ahead of a read is merged from the lookup's own S8
  // register, the ones further ahead come from the store
  task automatic between(int h, int n);
    for (int j = 0; j < n; j++) begin
      int other = (h + 1 + $urandom_range(HOT - 2)) % HOT;
      case ($urandom_range(
          7
      ))
        0: idle(1);
        1: issue(indexed(AFD_OPK_SCRUB_SET, hot_set[other], 2'($urandom)));
        2: begin
          op_t o = blank(AFD_OPK_DESC);
          o.len = rand_len();
          issue(o);
        end
        default: desc(other, $urandom_range(POOL - 1));
      endcase
    end
  endtask

  task automatic distance(int n);
    for (int i = 0; i < n; i++) begin
      for (int d = 1; d <= 6; d++) begin
        int h = $urandom_range(HOT - 1);
        int k = $urandom_range(POOL - 1);
        if ($urandom_range(1) != 0) begin
          pool_tag[h][k] = {20'($urandom), $urandom};
          issue(keyed(AFD_OPK_DELETE, h, (k + 1) % POOL));
          between(h, 1);
        end
        desc(h, k);
        between(h, d - 1);
        desc(h, k);
        between(h, d - 1);
        desc(h, k);
        idle($urandom_range(1));
      end
    end
  endtask

  // a way written without a new epoch must still age against the next op
  task automatic kept_epoch(int n);
    for (int i = 0; i < n; i++) begin
      int  h = $urandom_range(HOT - 1);
      int  k = $urandom_range(POOL - 1);
      op_t o;
      desc(h, k);
      for (int e = 0; e + 1 < int'(age_limit); e++) begin
        force_step = 1'b1;
        desc((h + 1) % HOT, $urandom_range(POOL - 1));
      end
      case ($urandom_range(
          2
      ))
        0: o = keyed(AFD_OPK_SETPROF, h, k);
        1: begin
          o = keyed(AFD_OPK_INSTALL, h, k);
          o.pin = 1'b0;
        end
        default: o = keyed(AFD_OPK_LOOKUP, h, k);
      endcase
      issue(o);
      force_step = 1'b1;
      if ($urandom_range(3) == 0) issue(indexed(AFD_OPK_SCRUB_SET, hot_set[h], 2'($urandom)));
      else desc(h, k);
      desc(h, k);
    end
  endtask

  // counts at the top of their range, in ways and, with fill set, in a shared
  // record. The shared records are flops of the lookup and are filled by
  // traffic: 16,385 descriptors of 16,383 bytes pass 2^28 - 1.
  task automatic saturate(bit fill);
    int unsigned keep = step_rate;
    way_t w;
    drain();
    step_rate = 0;
    for (int i = 0; i < 4; i++) begin
      w.valid = 1'b1;
      w.pin = 1'($urandom);
      w.cls = pool_cls[0][i+1];
      w.mark = cur_marks[w.cls];
      w.prof = 4'($urandom);
      w.tag = pool_tag[0][i+1];
      w.epoch = cur_epoch;
      w.ct = CNT_MAX - 28'($urandom_range(30000));
      w.cprev = 28'($urandom);
      poke(hot_set[0], i, w);
    end
    if (fill) begin
      for (int i = 0; i < 16390; i++) begin
        op_t o = keyed(AFD_OPK_DESC, 0, 5);
        o.len = 14'h3fff;
        issue(o);
      end
    end
    for (int i = 0; i < 12; i++) desc(0, 1 + (i % 6));
    step_rate = keep;
  endtask

  // two live copies of one key: the lower way is used until it goes
  task automatic duplicates(int n);
    for (int i = 0; i < n; i++) begin
      int   h = $urandom_range(HOT - 1);
      int   k = $urandom_range(POOL - 1);
      int   a = $urandom_range(2);
      int   b = $urandom_range(a + 1, 3);
      way_t w;
      drain();
      w.valid = 1'b1;
      w.pin = 1'b0;
      w.cls = pool_cls[h][k];
      w.mark = cur_marks[w.cls];
      w.tag = pool_tag[h][k];
      w.epoch = cur_epoch;
      w.ct = 28'($urandom_range(100000));
      w.cprev = 28'($urandom);
      w.prof = 4'($urandom);
      poke(hot_set[h], a, w);
      w.pin  = 1'($urandom);
      w.prof = 4'($urandom);
      poke(hot_set[h], b, w);
      desc(h, k);
      desc(h, k);
      case ($urandom_range(
          3
      ))
        0: issue(keyed(AFD_OPK_DELETE, h, k));
        1: issue(keyed(AFD_OPK_SETPROF, h, k));
        2: issue(keyed(AFD_OPK_UNPIN, h, k));
        default: issue(indexed(AFD_OPK_INIT_SET, hot_set[h], 2'($urandom)));
      endcase
      desc(h, k);
      issue(keyed(AFD_OPK_LOOKUP, h, k));
      desc(h, k);
    end
  endtask

  task automatic random_mix(int n);
    for (int i = 0; i < n; i++) begin
      int h = $urandom_range(HOT - 1);
      int k = $urandom_range(POOL - 1);
      int pick = $urandom_range(99);
      logic [11:0] s = ($urandom_range(9) == 0) ? 12'($urandom) : hot_set[h];
      op_t o;
      if (pick < 55) o = keyed(AFD_OPK_DESC, h, k);
      else if (pick < 63) o = blank(AFD_OPK_NONE);
      else if (pick < 68) o = keyed(AFD_OPK_INSTALL, h, k);
      else if (pick < 71) o = keyed(AFD_OPK_UNPIN, h, k);
      else if (pick < 74) o = keyed(AFD_OPK_SETPROF, h, k);
      else if (pick < 77) o = keyed(AFD_OPK_DELETE, h, k);
      else if (pick < 80) o = keyed(AFD_OPK_LOOKUP, h, k);
      else if (pick < 84) o = indexed(AFD_OPK_READ, s, 2'($urandom));
      else if (pick < 85) begin
        o = blank(AFD_OPK_FLUSH_MARK);
        o.cls = 3'($urandom_range(3));
      end else if (pick < 89) begin
        o = indexed(AFD_OPK_FLUSH_SET, s, 2'($urandom));
        o.cls = 3'($urandom_range(3));
      end else if (pick < 94) o = indexed(AFD_OPK_SCRUB_SET, s, 2'($urandom));
      else if (pick < 96) o = blank(AFD_OPK_SCRUB_SHARED);
      else if (pick < 97) o = indexed(AFD_OPK_INIT_SET, s, 2'($urandom));
      else if (pick < 98) o = blank(AFD_OPK_INIT_SHARED);
      else o = keyed(AFD_OPK_DESC, h, k);
      issue(o);
    end
  endtask

  // final table comparison
  function automatic void compare_table();
    for (int s = 0; s < 4096; s++) begin
      for (int i = 0; i < 4; i++) begin
        if (u_store.mem[s][i] !== pack_way(ref_tbl[s][i]))
          report($sformatf("table set %h way %0d differs from the model", s, i));
      end
    end
    for (int c = 0; c < 8; c++)
    if (dut.lk_shared_s7[c*RW+:RW] !== pack_rec(ref_sh[c]))
      report($sformatf("shared record %0d differs from the model", c));
  endfunction

  function automatic void need(string what, int unsigned count, int unsigned least);
    $display("  %-28s %0d", what, count);
    if (count < least)
      report($sformatf("coverage: %s seen %0d times, need %0d", what, count, least));
  endfunction

  int unsigned seed;
  int unsigned rounds;

  // an assertion in the bound checker stops the run early
  bit finished;

  final if (!finished) $display("brc_afd_lookup unit test FAILED: stopped at %0t", $time);

  initial begin
    finished = 1'b0;
    sch_op_s1 = '0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    void'($urandom(seed));
    age_max = (EPOCH_W >= 10) ? 255 : (1 << (EPOCH_W - 2)) - 1;

    cyc = 0;
    errors = 0;
    checked_ops = 0;
    force_step = 1'b0;
    step_rate = 40;
    cur_epoch = EPOCH_W'($urandom);
    cur_marks = 8'($urandom);
    age_limit = 4;
    hkey = {$urandom, $urandom};
    cfg_age_limit = 8'(age_limit);
    cfg_hash_key = hkey;
    for (int i = 0; i < DEPTH; i++) expq[i] = '{default: '0};
    ref_forget();

    // the shared records leave reset at zero
    for (int c = 0; c < 8; c++) ref_sh[c] = '{default: '0};
    for (int s = 0; s < 4096; s++) for (int i = 0; i < 4; i++) poke(12'(s), i, rand_way(-1));
    new_hot(1'b1);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int r = 0; r < int'(rounds); r++) begin
      step_rate = 40;
      same_flow(150);
      alternate(80);
      insert_then_hit(40);
      full_set(60);
      delete_evict(40);
      flush_classes(10);
      distance(12);
      saturate(r == 0);
      duplicates(8);
      random_mix(1500);

      // fast aging
      set_age(2);
      step_rate = 3;
      kept_epoch(20);
      random_mix(800);
      same_flow(60);
      set_age(3);
      kept_epoch(20);
      step_rate = 1;
      random_mix(300);
      step_rate = 25;
      set_age($urandom_range(2, (age_max < 8) ? age_max : 8));

      // reset in the middle of traffic
      random_mix(200);
      reset_under_traffic($urandom_range(1, 4));
      random_mix(100);
      reset_under_traffic(1);
      random_mix(100);

      // new hash key, init visits of the hot sets
      set_key({$urandom, $urandom});
      new_hot(1'b1);
      for (int h = 0; h < HOT; h++) issue(indexed(AFD_OPK_INIT_SET, hot_set[h], 2'($urandom)));
      for (int c = 0; c < 8; c++) begin
        op_t o;
        o = blank(AFD_OPK_INIT_SHARED);
        o.cls = 3'(c);
        issue(o);
      end
      random_mix(1000);
    end

    drain();
    compare_table();

    $display("lookup unit test, EPOCH_W %0d, seed %0d, %0d ops checked", EPOCH_W, seed,
             checked_ops);
    need("descriptor hits", cov_hit, 100);
    need("insertions", cov_insert, 100);
    need("shared fallbacks", cov_fallback, 50);
    need("saturated counts", cov_sat, 1);
    need("saturated shared counts", cov_sh_sat, 1);
    need("rollovers d=1", cov_d1, 10);
    need("rollovers d>=2", cov_d2, 10);
    need("evictions", cov_evict, 5);
    need("failed commands", cov_cmd_fail, 20);
    need("install into pinned set", cov_pin_full, 1);
    need("stale ways seen", cov_stale_way, 50);
    need("flushed ways seen", cov_flushed_way, 50);
    need("pinned with old mark", cov_pinned_flushed, 5);
    need("flush visit kills", cov_flush_kill, 5);
    need("flush visit pin marks", cov_flush_pin, 1);
    need("scrub kills", cov_scrub_kill, 5);
    need("scrub pinned rollovers", cov_scrub_roll, 5);
    need("same set back to back", cov_back_to_back, 500);
    need("same key back to back", cov_same_key, 200);
    need("kept epoch now stale", cov_kept_stale, 3);
    need("duplicate live keys", cov_dup, 10);
    for (int d = 1; d <= 6; d++) begin
      need($sformatf("insert then hit at d=%0d", d), cov_dist_ins[d], 10);
      need($sformatf("hit then hit at d=%0d", d), cov_dist_hit[d], 10);
    end
    need("install", cov_cmd[0], 20);
    need("unpin", cov_cmd[1], 20);
    need("set profile", cov_cmd[2], 20);
    need("delete", cov_cmd[3], 20);
    need("look up", cov_cmd[4], 20);
    need("read", cov_cmd[5], 20);
    finished = 1'b1;
    if (dut.u_lookup_chk.failures != 0)
      report($sformatf("%0d checker assertions failed", dut.u_lookup_chk.failures));
    if (errors == 0) begin
      $display("brc_afd_lookup unit test PASSED");
      $finish;
    end else begin
      $display("brc_afd_lookup unit test FAILED: %0d mismatches", errors);
      $fatal(1, "brc_afd_lookup unit test FAILED");
    end
  end

endmodule
