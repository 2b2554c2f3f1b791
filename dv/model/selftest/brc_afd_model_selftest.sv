module brc_afd_model_selftest;

  import brc_afd_model_pkg::*;

  localparam bit [63:0] KEY_RESET = 64'h7f4a_7c15_9e37_79b9;

  // drain of 200 Gb/s, default allotments
  localparam bit [27:0] A_DEFAULT = 28'd4266664;
  localparam bit [23:0] AR_RESET = 24'd8533333;

  brc_afd_model m;
  bit [191:0] qdepth;
  int unsigned failures;
  int unsigned checks;

  bit last_err;
  bit [31:0] last_rdata;
  bit [31:0] last_mask;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("FAIL cycle %0d: %s", m.cycle(), what);
    end
  endfunction

  // one cycle, optionally with an accepted descriptor and an evaluated access
  function automatic void tick(bit acc = 0, bit [63:0] sig = 0, bit [2:0] cls = 0,
                               bit [13:0] len = 0, bit eval = 0, bit write = 0,
                               bit [11:0] addr = 0, bit [31:0] wdata = 0, bit [3:0] strb = 4'hf);
    m.step(acc, sig, cls, len, qdepth, eval, write, addr, wdata, strb);
    if (eval) begin
      last_err   = m.apb_rsp_err;
      last_rdata = m.apb_rsp_rdata;
      last_mask  = m.apb_rsp_mask;
    end
  endfunction

  function automatic void go(longint unsigned t);
    if (m.cycle() > t) begin
      failures++;
      $display("FAIL: schedule asks for cycle %0d at cycle %0d", t, m.cycle());
    end
    while (m.cycle() < t) tick();
  endfunction

  function automatic void desc(bit [63:0] sig, bit [2:0] cls, bit [13:0] len);
    tick(.acc(1), .sig(sig), .cls(cls), .len(len));
  endfunction

  function automatic bit wr(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    tick(.eval(1), .write(1), .addr(addr), .wdata(data), .strb(strb));
    return last_err;
  endfunction

  function automatic void wr_ok(bit [11:0] addr, bit [31:0] data);
    bit err = wr(addr, data);
    check(!err, $sformatf("write 0x%03h = 0x%08h accepted", addr, data));
  endfunction

  function automatic void wr_err(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hf);
    bit err = wr(addr, data, strb);
    check(err, $sformatf("write 0x%03h = 0x%08h refused", addr, data));
    check(last_rdata == 0 && last_mask == '1, "refused write returns zero");
  endfunction

  function automatic void rd(bit [11:0] addr, bit [31:0] exp);
    tick(.eval(1), .addr(addr));
    check(!last_err, $sformatf("read 0x%03h without error", addr));
    check((last_rdata & last_mask) == (exp & last_mask),
          $sformatf("read 0x%03h = 0x%08h (mask 0x%08h), expected 0x%08h", addr, last_rdata,
                    last_mask, exp));
  endfunction

  function automatic void rd_err(bit [11:0] addr);
    tick(.eval(1), .addr(addr));
    check(last_err && last_rdata == 0, $sformatf("read 0x%03h refused", addr));
  endfunction

  // read checked on the given bits only, with every bit fixed by the model
  function automatic void rd_field(bit [11:0] addr, bit [31:0] field, bit [31:0] exp);
    tick(.eval(1), .addr(addr));
    check(!last_err && last_mask == '1 && (last_rdata & field) == exp,
          $sformatf("read 0x%03h = 0x%08h (mask 0x%08h), expected 0x%08h under 0x%08h", addr,
                    last_rdata, last_mask, exp, field));
  endfunction

  function automatic void rd_masked(bit [11:0] addr, bit [31:0] exp, bit [31:0] exp_mask);
    rd(addr, exp);
    check(last_mask == exp_mask, $sformatf("read 0x%03h mask 0x%08h, expected 0x%08h", addr,
                                           last_mask, exp_mask));
  endfunction

  // CMD_SIG_LO, CMD_SIG_HI and CMD_ARG written in cycles t, t+3 and t+6
  function automatic void command_args(longint unsigned t, bit [63:0] sig, bit [31:0] arg);
    go(t);
    wr_ok(12'h080, sig[31:0]);
    go(t + 3);
    wr_ok(12'h084, sig[63:32]);
    go(t + 6);
    wr_ok(12'h088, arg);
  endfunction

  // table command with the access of CMD_CTRL carried out in cycle t+9
  function automatic void command(longint unsigned t, bit [63:0] sig, bit [31:0] arg,
                                  bit [2:0] op);
    command_args(t, sig, arg);
    go(t + 9);
    wr_ok(12'h08c, {29'd0, op});
  endfunction

  // admit of ADMIT_BY_U is worked from the sample u of the verdict, for counts above the allotment
  localparam int ADMIT_BY_U = -1;

  function automatic void verdict(int admit, bit shared, bit [13:0] flow, bit [2:0] cls,
                                  bit [7:0] gen, bit [27:0] r, bit [27:0] c, bit [27:0] aprev,
                                  bit [27:0] acur);
    brc_afd_verdict_t v;
    bit exp_admit;
    bit exp_hold;
    longint unsigned factor;
    if (m.verdict_q.size() == 0) begin
      check(0, "verdict expected, queue empty");
      return;
    end
    v = m.verdict_q.pop_front();
    factor = 64'd65536 - 64'(v.u);
    exp_admit = (admit == ADMIT_BY_U) ?
        !((64'(aprev) << 16) < 64'(r) * factor || (64'(acur) << 16) < 64'(c) * factor) :
        admit[0];
    exp_hold = c > acur;
    check(v.admit == exp_admit && v.shared == shared && v.flow == flow && v.cls == cls &&
          v.gen == gen && v.r == r && v.c == c && v.aprev == aprev && v.acur == acur &&
          v.hold == exp_hold,
          $sformatf({"verdict of cycle %0d: admit %0d shared %0d flow 0x%04h class %0d gen %0d",
                     " r %0d c %0d aprev %0d acur %0d hold %0d u %0d; expected %0d %0d 0x%04h",
                     " %0d %0d %0d %0d %0d %0d %0d"}, v.accept_cycle, v.admit, v.shared, v.flow,
                    v.cls, v.gen, v.r, v.c, v.aprev, v.acur, v.hold, v.u, exp_admit, shared, flow,
                    cls, gen, r, c, aprev, acur, exp_hold));
  endfunction

  function automatic bit [63:0] sig_at(bit [11:0] set, bit [51:0] tag);
    return afd_sig_for(KEY_RESET, set, tag);
  endfunction

  // new model out of reset, with every queue empty
  function automatic void fresh_model(int unsigned epoch_w);
    m = new(epoch_w);
    qdepth = 0;
    m.reset();
  endfunction

  // hash

  task automatic test_hash();
    bit [11:0] set;
    bit [51:0] tag;
    bit [63:0] sig;
    bit [63:0] key;
    int unsigned count[4096];
    int unsigned distinct;
    int unsigned most;

    afd_hash(64'h1, 64'h0, set, tag);
    check(set == 12'h044 && tag == 52'h00080_0810_0004, "hash of 1 with a zero key");
    afd_hash(64'h0, 64'h1, set, tag);
    check(set == 12'h045 && tag == 52'h00080_0810_0004, "hash of 0 with key 1");
    afd_hash(64'h0, 64'h0, set, tag);
    check(set == 0 && tag == 0, "hash of 0 with a zero key");

    for (int i = 0; i < 2000; i++) begin
      sig = {$urandom(), $urandom()};
      key = (i < 1000) ? KEY_RESET : {$urandom(), $urandom()};
      afd_hash(sig, key, set, tag);
      check(afd_sig_for(key, set, tag) == sig, $sformatf("hash of 0x%016h decodes back", sig));
    end

    // a random function puts 16,384 keys into about 4,021 sets with at most about 13 in one,
    // and at 4,096 keys leaves about 18 beyond the four ways of their set
    for (int pass = 0; pass < 3; pass++) begin
      int unsigned overflow;
      for (int s = 0; s < 4096; s++) count[s] = 0;
      overflow = 0;
      for (int i = 0; i < 16384; i++) begin
        case (pass)
          0: sig = 64'(i);
          1: sig = 64'(i) << 32;
          default: sig = 64'h0123_4567_0000_0000 + 64'(i) * 64'h1_0000_0001;
        endcase
        afd_hash(sig, KEY_RESET, set, tag);
        count[set]++;
        if (i < 4096 && count[set] > 4) overflow++;
        if (i == 4095) begin
          check(overflow <= 72, $sformatf(
                "sequential signatures %0d: %0d of the first 4,096 find their set full", pass,
                overflow));
        end
      end
      distinct = 0;
      most = 0;
      for (int s = 0; s < 4096; s++) begin
        if (count[s] != 0) distinct++;
        if (count[s] > most) most = count[s];
      end
      check(distinct >= 3950 && most <= 16,
            $sformatf("sequential signatures %0d spread over %0d sets, at most %0d in one", pass,
                      distinct, most));
    end
  endtask

  // lfsr

  task automatic test_lfsr();
    bit [30:0] s;

    check(afd_lfsr_step1(31'h0000_ace1) == 31'h0001_59c3, "one step from 0xace1");
    check(afd_lfsr_step1(31'h7fff_ffff) == 31'h7fff_fffe, "one step from all ones");
    check(afd_lfsr_step16(31'h0000_0001) == 31'h0001_0883, "sixteen steps from 1");
    check(afd_lfsr_step16(31'h0001_0000) == 31'h0000_0158, "sixteen steps from a zero sample");
    s = 31'h0000_1234;
    for (int i = 0; i < 16; i++) s = afd_lfsr_step1(s);
    check(afd_lfsr_step16(31'h0000_1234) == s && s == 31'h1234_2418,
          "sixteen steps equal sixteen single steps");

    // the period itself is checked by scripts/lfsr_check.py
    s = 31'h0000_ace1;
    for (int i = 0; i < 100000; i++) begin
      s = afd_lfsr_step16(s);
      if (s == 0 || s == 31'h0000_ace1) break;
    end
    check(s == 31'h622e_854e, $sformatf("state 0x%08h after 100,000 leaps from 0xace1", s));
  endtask

  // rollover

  task automatic roll_case(int unsigned ew, int unsigned e_now, bit [13:0] len,
                           int unsigned epoch, bit [27:0] ct, bit [27:0] cprev,
                           bit [27:0] exp_ct, bit [27:0] exp_cprev, string what);
    afd_rollover(ew, e_now, len, epoch, ct, cprev);
    check(ct == exp_ct && cprev == exp_cprev && epoch == e_now,
          $sformatf("rollover %s: ct %0d cprev %0d epoch %0d", what, ct, cprev, epoch));
  endtask

  task automatic test_rollover();
    int unsigned epoch;
    bit [27:0] ct;
    bit [27:0] cprev;
    bit [27:0] ct_direct;
    bit [27:0] cprev_direct;

    roll_case(12, 7, 50, 7, 100, 33, 150, 33, "same window");
    roll_case(12, 7, 100, 7, 28'hfff_fff6, 0, 28'hfff_ffff, 0, "saturation");
    roll_case(12, 7, 0, 7, 28'hfff_ffff, 5, 28'hfff_ffff, 5, "saturated, zero length");
    roll_case(12, 8, 9, 7, 100, 33, 9, 100, "next window");
    roll_case(12, 9, 9, 7, 100, 33, 9, 0, "two windows on");
    roll_case(12, 0, 4, 4095, 70, 1, 4, 70, "next window across the wrap");
    roll_case(12, 1, 4, 4095, 70, 1, 4, 0, "two windows across the wrap");
    roll_case(6, 0, 4, 63, 70, 1, 4, 70, "next window, 6-bit epoch");
    roll_case(6, 1, 4, 63, 70, 1, 4, 0, "two windows, 6-bit epoch");
    roll_case(6, 5, 4, 5, 70, 1, 74, 1, "same window, 6-bit epoch");

    // a zero-length rollover leaves later rollovers unchanged
    for (int gap = 0; gap < 4; gap++) begin
      for (int first = 0; first <= gap; first++) begin
        epoch = 10;
        ct = 500;
        cprev = 40;
        afd_rollover(12, 10 + gap, 7, epoch, ct, cprev);
        ct_direct = ct;
        cprev_direct = cprev;
        epoch = 10;
        ct = 500;
        cprev = 40;
        afd_rollover(12, 10 + first, 0, epoch, ct, cprev);
        afd_rollover(12, 10 + gap, 7, epoch, ct, cprev);
        check(ct == ct_direct && cprev == cprev_direct && epoch == 10 + gap,
              $sformatf("zero-length rollover at +%0d before +%0d", first, gap));
      end
    end
  endtask

  // drop rule

  task automatic drop_case(bit [15:0] weight, bit [20:0] floor, bit [23:0] ar, int unsigned kc,
                           int unsigned kp, bit [15:0] u, bit [27:0] r, bit [27:0] c,
                           bit exp_admit, bit [27:0] exp_aprev, bit [27:0] exp_acur,
                           bit exp_hold, string what);
    bit admit;
    bit [27:0] aprev;
    bit [27:0] acur;
    bit hold;
    admit = afd_drop_rule(weight, floor, ar, kc, kp, u, r, c, aprev, acur, hold);
    check(admit == exp_admit && aprev == exp_aprev && acur == exp_acur && hold == exp_hold,
          $sformatf("drop rule %s: admit %0d aprev %0d acur %0d hold %0d", what, admit, aprev,
                    acur, hold));
  endtask

  // rows worked from the drop decision of the specification outside the model; weight 1.0 at
  // the reset AR gives (256 * 8533333) >> 11 = 1066666 per 2^14 cycles
  task automatic test_drop_rule();
    drop_case(16'h100, 0, AR_RESET, 2, 2, 0, A_DEFAULT, A_DEFAULT, 1, A_DEFAULT, A_DEFAULT, 0,
              "at Acur and Aprev, u 0");
    drop_case(16'h100, 0, AR_RESET, 2, 2, 0, 0, A_DEFAULT + 28'd1, 0, A_DEFAULT, A_DEFAULT, 1,
              "one byte over Acur, u 0");
    drop_case(16'h100, 0, AR_RESET, 2, 2, 1, 0, A_DEFAULT + 28'd1, 1, A_DEFAULT, A_DEFAULT, 1,
              "one byte over Acur, u 1");
    drop_case(16'h100, 0, AR_RESET, 2, 2, 16'hffff, 0, A_DEFAULT, 1, A_DEFAULT, A_DEFAULT, 0,
              "at Acur, u 65535");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 0, 1066666, 1000, 1, 1066666, 1066666, 0,
              "R at Aprev, u 0");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 0, 1066667, 1000, 0, 1066666, 1066666, 0,
              "R one byte over Aprev, u 0");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 1, 1066667, 1000, 1, 1066666, 1066666, 0,
              "R one byte over Aprev, u 1");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 21845, 1599999, 1000, 0, 1066666, 1066666, 0,
              "R 1.5 Aprev, u 21845");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 21846, 1599999, 1000, 1, 1066666, 1066666, 0,
              "R 1.5 Aprev, u 21846");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 32767, 2133332, 1000, 0, 1066666, 1066666, 0,
              "R twice Aprev, u 32767");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 32768, 2133332, 1000, 1, 1066666, 1066666, 0,
              "R twice Aprev, u 32768");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 21845, 0, 1599999, 0, 1066666, 1066666, 1,
              "C 1.5 Acur, u 21845");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 21846, 0, 1599999, 1, 1066666, 1066666, 1,
              "C 1.5 Acur, u 21846");
    drop_case(16'h100, 0, AR_RESET, 0, 0, 21846, 1066666, 1066667, 1, 1066666, 1066666, 1,
              "C one byte over, u 21846");
    drop_case(16'h100, 1000, 8, 0, 0, 0, 0, 1000, 1, 1000, 1000, 0,
              "floor, C at Acur");
    drop_case(16'h100, 1000, 8, 0, 0, 0, 0, 1001, 0, 1000, 1000, 1,
              "floor, C one byte over");
    drop_case(16'h100, 1000, 8, 0, 0, 21846, 1500, 1000, 1, 1000, 1000, 0,
              "floor, R 1.5 Aprev, u 21846");
    drop_case(16'h0, 1000, AR_RESET, 0, 0, 0, 0, 1001, 0, 1000, 1000, 0,
              "zero weight over the floor");
    drop_case(16'h0, 1000, AR_RESET, 0, 0, 16'hffff, 0, 1001, 1, 1000, 1000, 0,
              "zero weight over the floor, u 65535");
    drop_case(16'h100, 0, AR_RESET, 6, 0, 1, 1066667, 68266624, 1, 1066666, 68266624, 0,
              "R one byte over at kp 0, u 1");
    drop_case(16'h100, 0, AR_RESET, 6, 0, 1, 0, 68266625, 1, 1066666, 68266624, 1,
              "C one byte over at kc 6, u 1");
    drop_case(16'hffff, 0, 24'hff_ffff, 6, 6, 0, 28'hfff_ffff, 28'hfff_ffff, 1, 28'hfff_ffff, 28'hfff_ffff, 0,
              "saturated allotment");
    drop_case(16'h100, 0, AR_RESET, 6, 6, 0, 28'hfff_ffff, 28'hfff_ffff, 0, 68266624, 68266624, 1,
              "largest counts at a 28-bit allotment");
    drop_case(16'h0, 0, AR_RESET, 0, 0, 16'hffff, 0, 1, 0, 0, 0, 0,
              "zero allotment");
    drop_case(16'h80, 0, AR_RESET, 1, 1, 1, 1066666, 1066666, 1, 1066666, 1066666, 0,
              "half weight at kc 1");
    drop_case(16'h1, 0, AR_RESET, 0, 0, 0, 0, 4167, 0, 4166, 4166, 1,
              "weight 1/256 one byte over");
  endtask

  // end to end

  task automatic test_flow();
    bit [63:0] s[8];
    bit [63:0] sig_a;
    bit [63:0] sig_b;
    bit [63:0] sig_c;
    bit [63:0] sig_d;
    bit [63:0] flush_sig[5];
    bit [11:0] set;
    bit [51:0] tag;
    longint unsigned b;
    longint unsigned e;

    for (int k = 0; k < 8; k++) s[k] = sig_at(12'h123, 52'h1000 + 52'(k));
    sig_a = sig_at(12'h200, 52'h2000);
    sig_b = sig_at(12'h300, 52'h3000);
    sig_c = sig_at(12'h400, 52'h4000);
    sig_d = sig_at(12'h500, 52'h6000);
    for (int k = 0; k < 5; k++) flush_sig[k] = sig_at(12'h456, 52'h5000 + 52'(k));

    fresh_model(12);
    m.reset();

    // reset sweep, with a command held behind it
    rd(12'h000, 32'hafd0_0100);
    go(3);
    rd_masked(12'h004, 32'h1, 32'hffff_ffff);
    command(10, s[1], 32'h1, 3'd5);
    go(22);
    rd(12'h090, 32'h1);
    go(25);
    wr_err(12'h08c, 32'h5);
    go(4103);
    rd(12'h004, 32'h5);
    check(m.desc_blocked_next(), "slot after the sweep is forced for the command");
    rd(12'h004, 32'h4);
    go(4112);
    rd(12'h090, 32'h1);
    rd(12'h090, 32'h6);
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");

    // insertion, hits and fallback in set 0x123
    go(4120);
    desc(s[0], 1, 100);
    desc(s[0], 1, 50);
    desc(s[1], 1, 10);
    desc(s[2], 1, 10);
    desc(s[3], 1, 10);
    desc(s[4], 1, 7);
    desc(s[0], 2, 9);
    desc(s[4], 1, 3);
    desc(s[0], 1, 1);
    check(m.verdict_q[0].accept_cycle == 4120, "acceptance cycle counted from T0");
    verdict(1, 0, 14'h0123, 1, 0, 0, 100, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h0123, 1, 0, 0, 150, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h1123, 1, 0, 0, 10, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h2123, 1, 0, 0, 10, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h3123, 1, 0, 0, 10, A_DEFAULT, A_DEFAULT);
    verdict(1, 1, 14'd1, 1, 0, 0, 7, A_DEFAULT, A_DEFAULT);
    verdict(1, 1, 14'd2, 2, 0, 0, 9, A_DEFAULT, A_DEFAULT);
    verdict(1, 1, 14'd1, 1, 0, 0, 10, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h0123, 1, 0, 0, 151, A_DEFAULT, A_DEFAULT);

    // install with pin into the full set evicts way 0; a descriptor in w delays the start
    command(5000, s[4], 32'h151, 3'd1);
    desc(s[1], 1, 1);
    go(5019);
    rd(12'h090, 32'h5);
    rd(12'h090, 32'h0123_0002);
    rd(12'h094, 32'h0000_1004);
    rd(12'h098, 32'h0);
    rd(12'h09c, 32'h0000_051b);
    rd(12'h0a0, 32'h0);
    rd(12'h0a4, 32'h0);
    verdict(1, 0, 14'h1123, 1, 0, 0, 11, A_DEFAULT, A_DEFAULT);
    go(5030);
    desc(s[0], 1, 2);
    desc(s[4], 1, 20);
    verdict(1, 1, 14'd1, 1, 0, 0, 12, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h0123, 1, 0, 0, 20, A_DEFAULT, A_DEFAULT);

    // delete reports the raw entry, and the freed way takes the next new flow
    command(5040, s[1], 32'h1, 3'd4);
    go(5059);
    rd(12'h090, 32'h1123_000a);
    rd(12'h09c, 32'h0000_0010);
    rd(12'h0a0, 32'd11);
    go(5070);
    desc(s[5], 1, 4);
    verdict(1, 0, 14'h1123, 1, 0, 0, 4, A_DEFAULT, A_DEFAULT);

    // read by index, then unpin
    command(5080, 64'h0, 32'h0123_0000, 3'd6);
    go(5099);
    rd(12'h090, 32'h0123_000a);
    rd(12'h09c, 32'h0000_051b);
    rd(12'h0a0, 32'd20);
    command(5110, s[4], 32'h1, 3'd2);
    go(5129);
    rd(12'h090, 32'h0123_000a);
    rd(12'h09c, 32'h0000_0519);

    // four pinned ways leave no room for an install
    command(5140, s[4], 32'h101, 3'd1);
    command(5160, s[5], 32'h101, 3'd1);
    command(5180, s[2], 32'h101, 3'd1);
    command(5200, s[3], 32'h101, 3'd1);
    go(5219);
    rd(12'h090, 32'h3123_000a);
    rd(12'h09c, 32'h0000_001b);
    command(5230, s[6], 32'h1, 3'd1);
    go(5249);
    rd(12'h090, 32'h0000_0006);
    go(5252);
    desc(s[6], 1, 5);
    verdict(1, 1, 14'd1, 1, 0, 0, 17, A_DEFAULT, A_DEFAULT);

    // configuration for the commit
    go(10000);
    wr_ok(12'h100, 14);
    wr_ok(12'h104, 16);
    wr_ok(12'h210, 32'h041);
    wr_ok(12'h20c, 32'hff_ffff);
    wr_ok(12'h24c, 1000);
    rd(12'h100, 14);
    rd(12'h210, 32'h041);
    go(60000);
    wr_ok(12'h008, 1);
    go(60003);
    rd(12'h004, 32'h2);
    go(61000);
    wr_err(12'h200, 32'h4000);
    wr_err(12'h008, 1);
    wr_err(12'h300, 32'h100);

    // commit at the first boundary, 65535, which is also an update cycle; class 0 steps in
    // 65536 with the new increase shift, 8533333 + (8533333 >> 1), because its first descriptors
    // count for the seen flag only from 65546
    b = 65535;
    go(b - 1);
    desc(sig_a, 0, 1000);
    tick(.acc(1), .sig(sig_a), .cls(0), .len(1000), .eval(1), .addr(12'h0c0));
    check(last_rdata == {8'd0, AR_RESET}, "AR of class 0 in the commit cycle");
    qdepth[23:0] = 24'h02_0000;
    tick(.acc(1), .sig(sig_a), .cls(0), .len(1000), .eval(1), .addr(12'h0c0));
    check(last_rdata == {8'd0, AR_RESET}, "AR of class 0 in the first cycle of the new bank");
    rd(12'h0c0, 12799999);
    verdict(1, 0, 14'h0200, 0, 0, 0, 1000, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h0200, 0, 0, 0, 2000, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h0200, 0, 1, 2000, 1000, 4266664, 1066666);
    rd(12'h004, 32'h0001_0102);
    rd(12'h0c8, 1000);
    rd(12'h0cc, {8'd0, AR_RESET});
    rd(12'h100, 16);
    go(b + 10);
    rd(12'h004, 32'h0001_0102);
    go(b + 13);
    wr_err(12'h200, 32'h4000);
    wr_ok(12'h200, 32'h4000);
    rd(12'h004, 32'h0001_0100);
    // update cycles every 16 from 65551; class 0 steps in its visits 65552 and 65568, with the
    // depth of 65543 above QMAX: 12799999 - 799999, then 12000000 - 750000
    go(b + 17);
    rd(12'h0c0, 12799999);
    rd(12'h0c0, 12000000);
    rd(12'h100, 14);
    go(b + 33);
    rd(12'h0c0, 12000000);
    rd(12'h0c0, 11250000);
    rd(12'h0c8, 1000);

    // register map and errors
    go(70000);
    rd_err(12'h01c);
    rd_err(12'h214);
    rd_err(12'h2fc);
    rd_err(12'h380);
    rd_err(12'h0e0);
    rd_err(12'h10c);
    rd_err(12'h064);
    rd_err(12'hffc);
    wr_err(12'h000, 0);
    wr_err(12'h004, 0);
    wr_err(12'h0c4, 0);
    wr_err(12'h044, 0);
    wr_err(12'h090, 0);
    wr_err(12'h0a4, 0);
    wr_err(12'h010, 32'h1234, 4'h7);
    rd(12'h010, 32'hace1);
    wr_err(12'h100, 13);
    wr_err(12'h100, 21);
    wr_err(12'h104, 7);
    wr_ok(12'h104, 8);
    rd(12'h104, 8);
    wr_ok(12'h104, 16);
    wr_err(12'h010, 32'h8000_0000);
    wr_err(12'h010, 0);
    rd(12'h010, 32'hace1);
    wr_ok(12'h010, 32'hffff_ffff);
    rd(12'h010, 32'h7fff_ffff);
    wr_ok(12'h010, 32'h0001_0000);
    rd(12'h010, 32'h0001_0000);
    rd_err(12'h108);
    wr_err(12'h108, 32'hffff_ffff);
    wr_err(12'h014, 1);
    wr_err(12'h014, 32'h100);
    wr_err(12'h018, 3);
    wr_err(12'h018, 12);
    wr_err(12'h08c, 0);
    wr_err(12'h08c, 7);
    check(!m.init_busy(), "refused AGE_LIMIT write requests no sweep");
    rd(12'h014, 16);
    rd(12'h018, 11);
    wr_ok(12'h018, 4);
    rd(12'h018, 4);
    rd(12'h008, 0);
    rd(12'h00c, 0);
    rd(12'h040, 0);
    rd(12'h08c, 0);
    rd(12'h024, 32'h7f4a_7c15);
    rd(12'h020, 32'h9e37_79b9);
    wr_ok(12'h2f0, 32'hffff_ffff);
    rd(12'h2f0, 32'h00ff_0fff);
    wr_ok(12'h2f0, 32'h644);
    wr_ok(12'h088, 32'hffff_ffff);
    rd(12'h088, 32'h3fff_01f7);
    wr_ok(12'h37c, 32'hffff_ffff);
    rd(12'h37c, 32'h001f_ffff);
    wr_ok(12'h378, 32'hffff_ffff);
    rd(12'h378, 32'h0000_ffff);
    wr_ok(12'h008, 0);
    rd(12'h004, 32'h0001_0100);

    // the decayed share of class 0 and seeded samples: Acur = (256 * 64) >> 11 = 8
    go(81919);
    rd(12'h004, 32'h0001_0100);
    rd(12'h004, 32'h0002_0100);
    go(82000);
    rd(12'h0c0, 64);
    go(82005);
    wr_ok(12'h010, 1);
    check(m.lfsr_state() == 1, "seed loaded in the completion cycle");
    desc(sig_b, 0, 100);
    desc(sig_b, 0, 100);
    verdict(0, 0, 14'h0300, 0, 1, 0, 100, 8, 8);
    verdict(0, 0, 14'h0300, 0, 1, 0, 200, 8, 8);
    go(82010);
    tick(.acc(1), .sig(sig_d), .cls(4), .len(100), .eval(1), .write(1), .addr(12'h010),
         .wdata(32'hffff));
    check(m.lfsr_state() == 31'h0000_ffff, "seed replaces the advance of the write cycle");
    desc(sig_b, 0, 100);
    verdict(1, 0, 14'h0500, 4, 1, 0, 100, 1066666, 1066666);
    verdict(1, 0, 14'h0300, 0, 1, 0, 300, 8, 8);
    go(82030);
    wr_ok(12'h040, 0);
    go(82033);
    rd(12'h044, 4);
    rd(12'h048, 0);
    rd(12'h04c, 3100);
    rd(12'h050, 0);
    rd(12'h054, 2);
    rd(12'h058, 0);
    rd(12'h05c, 200);
    rd(12'h060, 0);

    // snapshot in the middle of a burst takes the descriptors up to w - 13
    go(90000);
    for (int i = 0; i < 20; i++) desc(sig_c, 3, 10);
    tick(.acc(1), .sig(sig_c), .cls(3), .len(10), .eval(1), .write(1), .addr(12'h040),
         .wdata(3));
    go(90024);
    rd(12'h044, 9);
    rd(12'h04c, 90);
    rd(12'h054, 0);
    go(90040);
    wr_ok(12'h040, 3);
    go(90043);
    rd(12'h044, 21);
    rd(12'h04c, 210);
    for (int i = 0; i < 21; i++)
      verdict(1, 0, 14'h0400, 3, 1, 0, 28'(10 * (i + 1)), 1066666, 1066666);

    // flush of class 5
    go(100000);
    for (int k = 0; k < 4; k++) desc(flush_sig[k], 5, 10);
    desc(flush_sig[4], 5, 5);
    go(100010);
    wr_ok(12'h00c, 5);
    desc(flush_sig[0], 5, 10);
    desc(flush_sig[0], 5, 10);
    tick();
    for (int k = 0; k < 4; k++) desc(flush_sig[k], 5, 10);
    desc(flush_sig[4], 5, 7);
    for (int k = 0; k < 4; k++) verdict(1, 0, 14'(k * 4096 + 12'h456), 5, 1, 0, 10, 1066666,
                                        1066666);
    verdict(1, 1, 14'd5, 5, 1, 0, 5, 1066666, 1066666);
    verdict(1, 0, 14'h0456, 5, 1, 0, 20, 1066666, 1066666);
    verdict(1, 0, 14'h0456, 5, 1, 0, 30, 1066666, 1066666);
    for (int k = 0; k < 4; k++) verdict(1, 0, 14'(k * 4096 + 12'h456), 5, 1, 0, 10, 1066666,
                                        1066666);
    verdict(1, 1, 14'd5, 5, 1, 0, 7, 1066666, 1066666);
    // the sweep takes every idle slot from 100019 on, so its last visit is in 104114
    go(100030);
    wr_err(12'h00c, 2);
    rd_field(12'h004, 32'h18, 32'h08);
    go(104113);
    rd_field(12'h004, 32'h18, 32'h08);
    wr_err(12'h00c, 2);
    wr_ok(12'h00c, 2);
    rd_field(12'h004, 32'h18, 32'h08);
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");

    // hash key change under traffic
    e = 240000;
    go(e);
    wr_ok(12'h020, 32'h1234_5678);
    desc(sig_a, 0, 1);
    verdict(1, 0, 14'h0200, 0, 1, 0, 1, 8, 8);
    check(m.desc_blocked_next(), "desc_ready low from w + 1");
    go(e + 3);
    rd_masked(12'h004, 32'h000b_0101, 32'hffff_ffff);
    command(e + 10, sig_a, 32'h0, 3'd5);
    go(e + 4120);
    rd(12'h004, 32'h000b_0105);
    rd(12'h004, 32'h000b_0104);
    check(m.working_key() == 64'h7f4a_7c15_1234_5678, "working key loaded by the sweep");
    go(e + 4129);
    rd(12'h090, 32'h5);
    rd(12'h090, 32'h6);
    go(e + 4140);
    desc(sig_a, 0, 5);
    afd_hash(sig_a, 64'h7f4a_7c15_1234_5678, set, tag);
    verdict(1, 0, {2'b00, set}, 0, 1, 0, 5, 8, 8);
    begin
      bit live;
      bit pinned;
      bit [2:0] cls;
      bit [3:0] prof;
      bit [51:0] stored_tag;
      bit [27:0] ct;
      bit [27:0] cprev;
      m.get_entry({2'b00, set}, live, pinned, cls, prof, stored_tag, ct, cprev);
      check(live && !pinned && cls == 0 && prof == 0 && stored_tag == tag && ct == 5 && cprev == 0,
            "entry inserted under the new key");
    end
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");

    // a descriptor inside the sweep is reported
    go(e + 5000);
    wr_ok(12'h014, 20);
    tick();
    m.verbose = 0;
    desc(sig_a, 0, 5);
    check(m.rule_errors == 1, "descriptor during a sweep flagged");
    void'(m.verdict_q.pop_front());

    // reset under traffic
    desc(sig_a, 0, 5);
    m.reset();
    m.reset();
    check(m.verdict_q.size() == 0 && m.cycle() == 0, "reset discards verdicts, T0 is cycle 0");
    rd(12'h010, 32'hace1);
    rd_err(12'h108);
    rd(12'h004, 32'h1);
    rd(12'h0c0, {8'd0, AR_RESET});
    rd(12'h014, 16);
    rd(12'h100, 16);
  endtask

  // maintenance slots against descriptors, init sweep restart, marks of pinned flows
  task automatic test_slots();
    bit [63:0] x;

    fresh_model(12);

    // a restarted sweep holds a marker and a command, which then take the next two slots
    x = sig_at(12'h777, 52'h7000);
    command_args(4990, x, 32'h6);
    go(5000);
    wr_ok(12'h024, 32'h0bad_cafe);
    go(5010);
    wr_ok(12'h014, 20);
    go(5020);
    check(m.working_key() == KEY_RESET, "working key held until the restarted sweep starts");
    wr_ok(12'h00c, 6);
    go(5023);
    wr_ok(12'h08c, 5);
    go(9130);
    rd(12'h004, 32'hd);
    check(m.desc_blocked_next(), "marker slot after the sweep is forced");
    rd(12'h004, 32'hc);
    check(m.desc_blocked_next(), "command slot after the marker is forced");
    tick();
    check(!m.desc_blocked_next(), "descriptors accepted after the two forced slots");
    check(m.working_key() == 64'h0bad_cafe_9e37_79b9, "working key of the restarted sweep");
    go(9140);
    rd(12'h090, 32'h1);
    rd(12'h090, 32'h6);
    rd(12'h014, 20);

    // a commit written in a boundary cycle waits for the next one
    go(65535);
    wr_ok(12'h008, 1);
    rd(12'h004, 32'h0001_0002);
    go(131072);
    rd(12'h004, 32'h0002_0102);

    // flush marker and command written under saturating traffic
    x = m.sig_in_set(12'h777, 52'h7000);
    go(150200);
    desc(x, 6, 10);
    command_args(150290, x, 32'h6);
    go(150300);
    wr_ok(12'h00c, 6);
    for (int i = 0; i < 32; i++) begin
      if (i == 2) tick(.acc(1), .sig(x), .cls(6), .len(1), .eval(1), .write(1), .addr(12'h08c),
                       .wdata(5));
      else desc(x, 6, 1);
      check(!m.desc_blocked_next() || i == 31, "descriptors accepted while the marker waits");
    end
    check(m.desc_blocked_next(), "marker forced 32 cycles after its write");
    tick();
    check(!m.desc_blocked_next(), "command not forced before its own 32 cycles");
    desc(x, 6, 2);
    desc(x, 6, 2);
    check(m.desc_blocked_next(), "command forced 32 cycles after its write");
    tick();
    go(150344);
    rd(12'h090, 32'h5);
    rd(12'h090, 32'h0777_000a);
    rd(12'h0a0, 4);
    verdict(1, 0, 14'h0777, 6, 1, 0, 10, A_DEFAULT, A_DEFAULT);
    for (int i = 0; i < 32; i++)
      verdict(1, 0, 14'h0777, 6, 1, 0, 28'(11 + i), A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h0777, 6, 1, 0, 2, A_DEFAULT, A_DEFAULT);
    verdict(1, 0, 14'h0777, 6, 1, 0, 4, A_DEFAULT, A_DEFAULT);

    // pin, then a second flush, with the pinned entry read before and after the sweep passes
    // its set (visit 1,911); the sweep gives way to the commands in 160110 and 162010 and to the
    // descriptor in 160200, so its last visit is in 164100
    command(150400, x, 32'h106, 3'd1);
    go(150419);
    rd(12'h09c, 32'h0002_006b);
    go(160000);
    wr_ok(12'h00c, 6);
    command(160100, 64'h0, 32'h0777_0000, 3'd6);
    go(160119);
    rd(12'h09c, 32'h0002_006b);
    go(160200);
    desc(x, 6, 5);
    verdict(1, 0, 14'h0777, 6, 1, 0, 9, A_DEFAULT, A_DEFAULT);
    command(162000, 64'h0, 32'h0777_0000, 3'd6);
    go(162019);
    rd(12'h09c, 32'h0002_006f);
    go(164099);
    wr_err(12'h00c, 1);
    rd_field(12'h004, 32'h18, 32'h08);
    rd_field(12'h004, 32'h18, 32'h00);

    // a commit whose completion cycle is a boundary is carried out there
    go(196606);
    wr_ok(12'h008, 1);
    rd(12'h004, 32'h0002_0102);
    rd(12'h004, 32'h0003_0202);

    // unpin in a later window rolls the record over
    command(200000, x, 32'h6, 3'd2);
    go(200019);
    rd(12'h09c, 32'h0003_006d);
    rd(12'h0a0, 0);
    rd(12'h0a4, 9);
    go(200100);
    desc(x, 6, 3);
    verdict(1, 0, 14'h0777, 6, 2, 9, 3, A_DEFAULT, A_DEFAULT);
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");
  endtask

  // descriptors of one flow in every cycle that desc_ready allows, with an optional access
  longint unsigned forced[$];

  function automatic void full_tick(bit eval = 0, bit write = 0, bit [11:0] addr = 0,
                                    bit [31:0] wdata = 0);
    if (m.desc_blocked_next()) begin
      forced.push_back(m.cycle());
      tick(.eval(eval), .write(write), .addr(addr), .wdata(wdata));
    end else begin
      tick(.acc(1), .sig(64'h0000_0000_0000_00f1), .cls(1), .len(64), .eval(eval), .write(write),
           .addr(addr), .wdata(wdata));
    end
    if (m.verdict_q.size() != 0) void'(m.verdict_q.pop_front());
  endfunction

  function automatic void full_until(longint unsigned t);
    while (m.cycle() < t) full_tick();
  endfunction

  function automatic int forced_between(longint unsigned from, longint unsigned to);
    int n = 0;
    foreach (forced[i]) if (forced[i] >= from && forced[i] <= to) n++;
    return n;
  endfunction

  function automatic bit was_forced(longint unsigned t);
    foreach (forced[i]) if (forced[i] == t) return 1;
    return 0;
  endfunction

  // flush sweep under saturating traffic with commands, ended by an init sweep; scrub passes
  task automatic test_sweeps();
    longint unsigned w;
    longint unsigned x;

    // marker forced in w+32, visit k in w+32+32k; command A written 10 cycles after visit 100
    // goes first in the forced slot before visit 101; command B written 31 cycles after visit 200
    // takes the slot of visit 201, which moves to the next cycle, so x = w+131,105
    fresh_model(12);
    forced.delete();
    go(4104);
    full_until(9999);
    full_tick(.eval(1), .write(1), .addr(12'h00c), .wdata(3));
    check(!last_err, "flush under traffic accepted");
    w = 10000;
    full_until(w + 100);
    check(forced_between(w, w + 100) == 3 && was_forced(w + 32) && was_forced(w + 64) &&
          was_forced(w + 96), "marker and first visits forced every 32 cycles");
    full_until(w + 3241);
    full_tick(.eval(1), .write(1), .addr(12'h08c), .wdata(5));
    full_until(w + 3271);
    full_tick(.eval(1), .addr(12'h090));
    check(last_rdata == 32'h1, "command A busy before s+9");
    full_tick(.eval(1), .addr(12'h090));
    check(last_rdata == 32'h6, "command A result in s+9");
    full_until(w + 3301);
    check(forced_between(w + 3240, w + 3300) == 3 && was_forced(w + 3263) &&
          was_forced(w + 3264) && was_forced(w + 3296), "command A ahead of visit 101");
    full_until(w + 6462);
    full_tick(.eval(1), .write(1), .addr(12'h08c), .wdata(5));
    full_until(w + 6501);
    check(forced_between(w + 6430, w + 6500) == 4 && was_forced(w + 6432) &&
          was_forced(w + 6464) && was_forced(w + 6465) && was_forced(w + 6497),
          "command B in the slot of visit 201, which follows it");
    x = w + 131105;
    full_until(x - 1);
    full_tick(.eval(1), .addr(12'h004));
    check(last_rdata[4:3] == 2'b01, "FLUSH_BUSY high in x - 1");
    full_tick(.eval(1), .write(1), .addr(12'h00c), .wdata(4));
    check(last_err, "FLUSH carried out in x refused");
    check(was_forced(x) && forced_between(w, x) == 4099, "4,096 visits, a marker and two commands");
    full_tick(.eval(1), .write(1), .addr(12'h00c), .wdata(4));
    check(!last_err, "FLUSH carried out in x + 1 accepted");
    full_tick(.eval(1), .addr(12'h004));
    check(last_rdata[4:3] == 2'b01, "FLUSH_BUSY high again");
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");

    // the new marker is forced in x+34 and visit 1 in x+66; idle from x+100 the sweep takes every
    // slot until the key sweep starts in s = 142,017, which ends it
    full_until(x + 100);
    check(was_forced(x + 34) && was_forced(x + 66) && was_forced(x + 98) &&
          forced_between(x + 1, x + 100) == 3, "second marker and its first visits forced");
    go(142000);
    wr_ok(12'h020, 32'h5555_aaaa);
    go(142016);
    rd_field(12'h004, 32'h19, 32'h09);
    wr_err(12'h00c, 0);
    rd_field(12'h004, 32'h19, 32'h01);
    wr_ok(12'h00c, 0);
    go(146000);
    rd_field(12'h004, 32'h19, 32'h09);
    go(146121);
    check(m.desc_blocked_next(), "marker held by the init sweep forced after its last visit");
    rd_field(12'h004, 32'h19, 32'h08);
    go(150217);
    rd_field(12'h004, 32'h19, 32'h08);
    rd_field(12'h004, 32'h19, 32'h00);

    // scrub every 16 windows of 2^14 cycles: the pass of epoch 16 runs from 311,296, gives way
    // to a flush sweep from 312,001 to 316,097 and makes its last visit in 319,496
    fresh_model(12);
    forced.delete();
    go(10);
    wr_ok(12'h018, 4);
    wr_ok(12'h100, 14);
    wr_ok(12'h008, 1);
    go(311295);
    rd_field(12'h004, 32'h18, 32'h00);
    rd_field(12'h004, 32'h18, 32'h10);
    go(312000);
    wr_ok(12'h00c, 2);
    go(316097);
    rd_field(12'h004, 32'h18, 32'h18);
    rd_field(12'h004, 32'h18, 32'h10);
    go(319496);
    rd_field(12'h004, 32'h18, 32'h10);
    rd_field(12'h004, 32'h18, 32'h00);

    // under full load the pass of epoch 32 (from 573,440) keeps P = 4 when SCRUB_CFG = 5 is
    // written in 600,000, so it is late from t0 = 638,976, the first cycle of epoch 36, and takes
    // only the forced cycles t0+4k; a flush written in 639,465 takes the forced cycle 639,468 for
    // its marker, so the pass ends one forced cycle later, in t0+16,420, while the flush sweep
    // gives way to it in 639,500 and makes its visits in 639,501 and every 32 cycles after, the
    // last in 770,541; no pass starts at epochs 40 and 44, which are not multiples of 2^5
    full_until(573439);
    full_tick(.eval(1), .addr(12'h004));
    check(last_rdata[4] == 0, "SCRUB_ACTIVE low in the boundary cycle");
    full_tick(.eval(1), .addr(12'h004));
    check(last_rdata[4] == 1, "SCRUB_ACTIVE high after the boundary into epoch 32");
    full_until(600000);
    full_tick(.eval(1), .write(1), .addr(12'h018), .wdata(5));
    check(!last_err, "SCRUB_CFG written in a running pass");
    full_until(639464);
    full_tick(.eval(1), .write(1), .addr(12'h00c), .wdata(5));
    check(!last_err, "flush in a late pass accepted");
    full_until(639505);
    check(was_forced(639468) && was_forced(639500) && was_forced(639501) &&
          forced_between(639465, 639503) == 10, "marker and scrub visit ahead of the flush visit");
    full_until(655396);
    full_tick(.eval(1), .addr(12'h004));
    check(last_rdata[4:3] == 2'b11, "SCRUB_ACTIVE high in the last visit");
    check(forced_between(0, 638979) == 0 && was_forced(638980) && was_forced(638984) &&
          was_forced(655396) && forced_between(638980, 655396) == 4105 + 497,
          "late pass forces every fourth cycle");
    full_tick(.eval(1), .addr(12'h004));
    check(last_rdata[4:3] == 2'b01, "SCRUB_ACTIVE low after 4,104 visits");
    full_until(770541);
    full_tick(.eval(1), .addr(12'h004));
    check(last_rdata[4:3] == 2'b01 && was_forced(770541), "flush sweep in its last visit");
    full_tick(.eval(1), .addr(12'h004));
    check(last_rdata[4:3] == 2'b00 && forced_between(655397, 770542) == 3599,
          "flush visits every 32 cycles once the pass is over");
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");
  endtask

  // AR of class c in the cycle of the read, optionally with a descriptor in the same cycle
  function automatic void ar_is(int c, bit [23:0] exp, bit acc = 0, bit [63:0] sig = 0,
                                bit [2:0] cls = 0, bit [13:0] len = 0);
    tick(.acc(acc), .sig(sig), .cls(cls), .len(len), .eval(1), .addr(12'h0c0 + 12'(4 * c)));
    check(!last_err && last_rdata == {8'd0, exp}, $sformatf(
          "AR of class %0d 0x%06h, expected 0x%06h", c, last_rdata, exp));
  endfunction

  // command status and the five result registers, read in consecutive cycles
  function automatic void result_is(bit [31:0] status, bit [51:0] tag, bit [31:0] flags,
                                    bit [27:0] ct, bit [27:0] cprev);
    rd(12'h090, status);
    rd_masked(12'h094, tag[31:0], '1);
    rd_masked(12'h098, {12'd0, tag[51:32]}, '1);
    rd_masked(12'h09c, flags, '1);
    rd_masked(12'h0a0, {4'd0, ct}, '1);
    rd_masked(12'h0a4, {4'd0, cprev}, '1);
  endfunction

  // one averaging and step datapath visits class t mod 8; bank B1 (TUPD 16381, increase shift 1,
  // decrease shift 2) from 65536, bank B2 (TUPD 8, shifts 2 and 3, class 7 ARMIN 9700000, class 2
  // ARMAX 5000000) from 81920; the average shift is 0, so a step in t sees the depth of t - 9;
  // below QMIN a class rises when one of its flows is held or it has had no traffic for a window
  task automatic test_fair_share();
    bit [63:0] x;
    bit [63:0] y;
    bit [63:0] light;
    bit [63:0] heavy[4];
    bit [23:0] ar_b1;
    int unsigned held_late;

    fresh_model(12);
    x = sig_at(12'h0aa, 52'h7777);
    y = sig_at(12'h0ab, 52'h7778);
    light = sig_at(12'h0ac, 52'h7779);
    for (int i = 0; i < 4; i++) heavy[i] = sig_at(12'h0b0 + 12'(i), 52'h7000 + 52'(i));

    go(10);
    wr_ok(12'h100, 14);
    wr_ok(12'h104, 16381);
    for (int c = 0; c < 8; c++) begin
      wr_ok(12'h210 + 12'(32 * c), 32'h021);
      wr_ok(12'h20c + 12'(32 * c), 32'hff_ffff);
    end

    // new flows of classes 1 and 7 take profile 1, of weight 1/256, from B1
    wr_ok(12'h230, 32'h0001_0021);
    wr_ok(12'h2f0, 32'h0001_0021);
    wr_ok(12'h308, 1);
    wr_ok(12'h008, 1);

    // one flow of each odd class at 16,383 bytes every fourth cycle is above its allotment from
    // about 61,000 on, so those classes are held when they step after 65535; class 2 has seen a
    // flow within its allotment, and classes 0, 4 and 6 no traffic
    go(59990);
    desc(light, 2, 100);
    go(60000);
    for (int t = 0; t < 5400; t++) desc(heavy[t%4], 3'(2 * (t % 4) + 1), 14'd16383);
    held_late = 0;
    while (m.verdict_q.size() != 0) begin
      brc_afd_verdict_t v;
      v = m.verdict_q.pop_front();
      if (v.accept_cycle >= 61500 && v.hold) held_late++;
    end
    check(held_late == 3900, $sformatf("%0d of 3,900 heavy descriptors from 61,500 held",
                                       held_late));

    // the commit in 65535 is also an update cycle of the reset bank, so every class steps in
    // its first visit with the increase shift of B1: 8533333 + 4266666, except class 2
    ar_b1 = 24'd12799999;
    go(65535);
    ar_is(7, AR_RESET);
    go(65539);
    ar_is(3, AR_RESET);
    ar_is(3, ar_b1);
    ar_is(6, AR_RESET);
    ar_is(7, AR_RESET);
    go(65543);
    ar_is(7, AR_RESET);
    ar_is(7, ar_b1);
    ar_is(0, ar_b1);
    ar_is(6, ar_b1);
    ar_is(1, ar_b1);
    ar_is(2, AR_RESET);

    // y is above its allotment of 12799999 >> 11 = 6249
    go(65550);
    desc(y, 1, 10000);
    verdict(ADMIT_BY_U, 0, 14'h00ab, 1, 1, 0, 10000, 24996, 6249);

    go(66000);
    wr_ok(12'h104, 8);
    for (int c = 0; c < 8; c++) wr_ok(12'h210 + 12'(32 * c), 32'h032);
    wr_ok(12'h2e8, 9700000);
    wr_ok(12'h24c, 5000000);
    rd(12'h104, 8);

    // depths: decrease for classes 0, 5 and 7, below QMIN for classes 1 and 4, hold for 2, 3
    // and 6
    go(70000);
    wr_ok(12'h008, 1);
    qdepth = {24'h02_0000, 24'h00_8000, 24'h02_0000, 24'h0, 24'h00_8000, 24'h00_8000, 24'h0,
              24'h02_0000};

    // class 4 is seen in the window before B2, so it does not rise below QMIN in 81932; the flow
    // of class 2 keeps way 0 of the set
    go(81000);
    desc(light, 4, 100);
    verdict(1, 0, 14'h10ac, 4, 1, 0, 100, 6399996, 1599999);

    // class 4 is above QMAX only in 81915, which its visit in 81916 samples
    go(81915);
    qdepth[4*24+:24] = 24'h02_0000;
    tick();
    qdepth[4*24+:24] = 24'h0;

    // update cycle 81916: classes 5 and 6 step with B1, class 7 steps in the commit cycle 81919
    // with B1 (12799999 - 3199999) and is clamped to the ARMIN of B2; class 2 is clamped to the
    // ARMAX of B2 at the commit, before its step
    ar_is(7, ar_b1);
    ar_is(5, ar_b1);
    ar_is(5, 9600000);
    check(m.generation() == 1, "commit not carried out before 81919");
    tick(.acc(1), .sig(x), .cls(7), .len(100), .eval(1), .addr(12'h0dc));
    check(last_rdata == {8'd0, ar_b1}, "AR of class 7 in the commit cycle");
    qdepth[7*24+:24] = 24'h0;
    tick(.acc(1), .sig(x), .cls(7), .len(100), .eval(1), .addr(12'h0dc));
    check(last_rdata == 9700000, "class 7 stepped with B1 and clamped to the ARMIN of B2");
    verdict(1, 0, 14'h00aa, 7, 1, 0, 100, 24996, 6249);
    verdict(1, 0, 14'h00aa, 7, 2, 100, 100, 4736, 4736);

    // class 1 rises with B2 because of y, class 4 falls with B2 and does not rise again, and
    // x keeps class 7 held for its steps in 81935, 81943 and 81951
    ar_is(2, 5000000);
    ar_is(0, 11200000, 1, x, 7, 8000);
    ar_is(1, 15999998);
    ar_is(4, ar_b1);
    ar_is(4, 11200000);
    ar_is(6, ar_b1);
    ar_is(3, ar_b1);

    // B2 updates every 8 cycles from 81927; class 7 is visited in each update cycle and keeps
    // its step flag, so it steps in 81935, 81943 and 81951
    ar_is(0, 11200000);
    ar_is(0, 9800000);
    desc(x, 7, 8000);
    go(81933);
    ar_is(4, 11200000);
    go(81935);
    ar_is(7, 9700000);
    ar_is(0, 9800000);
    ar_is(7, 12125000);
    ar_is(0, 8575000, 1, x, 7, 8000);
    ar_is(2, 5000000);
    go(81943);
    ar_is(7, 12125000);
    ar_is(7, 15156250);
    go(81952);
    ar_is(7, 24'hff_ffff);
    ar_is(4, 11200000);
    verdict(ADMIT_BY_U, 0, 14'h00aa, 7, 2, 100, 8100, 4736, 4736);
    verdict(ADMIT_BY_U, 0, 14'h00aa, 7, 2, 100, 16100, 4736, 4736);
    verdict(ADMIT_BY_U, 0, 14'h00aa, 7, 2, 100, 24100, 5920, 5920);
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");
  endtask

  // held and seen flags at TUPD_CFG = 8 from the commit in 65535, below QMIN: class 2 steps in
  // 65538 + 8n with increase shift 4, and new flows of class 2 take profile 2 of weight 1/256,
  // so that Acur = AR >> 11
  task automatic test_held();
    bit [63:0] none;
    bit [63:0] over;
    bit [63:0] idle;

    fresh_model(12);
    none = sig_at(12'h0c1, 52'h1);
    over = sig_at(12'h0c2, 52'h2);
    idle = sig_at(12'h0c3, 52'h3);

    go(10);
    wr_ok(12'h100, 14);
    wr_ok(12'h104, 8);
    wr_ok(12'h250, 32'h0002_0644);
    wr_ok(12'h24c, 32'hff_ffff);
    wr_ok(12'h26c, 32'hff_ffff);
    wr_ok(12'h310, 1);
    wr_ok(12'h008, 1);

    // a flow of class 2 in the first window keeps its seen flag up through the second
    go(60000);
    desc(none, 2, 0);
    verdict(1, 0, 14'h00c1, 2, 0, 0, 0, A_DEFAULT, A_DEFAULT);

    // class 3 rises in 65539, 65547 and 65555 until its first descriptor counts in 65557
    go(65539);
    ar_is(2, AR_RESET);
    ar_is(3, 9066666, 1, none, 2, 0);
    tick();
    desc(over, 2, 5000);
    go(65545);
    desc(idle, 3, 100);
    verdict(1, 0, 14'h00c1, 2, 1, 0, 0, A_DEFAULT, 1066666);
    verdict(ADMIT_BY_U, 0, 14'h00c2, 2, 1, 0, 5000, 16664, 4166);
    verdict(1, 0, 14'h00c3, 3, 1, 0, 100, 4533332, 1133333);

    // over, accepted in 65542, sets the flag at the end of 65554, a step cycle, so the flag
    // stays for the step in 65562
    go(65553);
    ar_is(2, AR_RESET);
    check(!m.held_flag(2), "flag set before the end of t+12");
    ar_is(2, AR_RESET);
    check(m.held_flag(2), "flag set at the end of t+12 lost in the step of the same cycle");
    ar_is(2, AR_RESET);
    ar_is(3, 10235415);
    go(65562);
    ar_is(2, AR_RESET);
    ar_is(2, 9066666);
    check(!m.held_flag(2), "flag not cleared by the step");
    ar_is(3, 10235415);
    go(65571);
    ar_is(2, 9066666);

    // accepted in 65589, set at the end of 65601, seen by the step in 65602
    go(65589);
    desc(over, 2, 100);
    verdict(ADMIT_BY_U, 0, 14'h00c2, 2, 1, 0, 5100, 17708, 4427);
    go(65600);
    ar_is(2, 9066666);
    check(!m.held_flag(2), "flag set at the end of t+11");
    ar_is(2, 9066666);
    check(m.held_flag(2), "flag not set at the end of t+12");
    ar_is(2, 9066666);
    ar_is(2, 9633332);
    go(65611);
    ar_is(2, 9633332);

    // a flag set before a commit is kept through it and used with the new increase shift 2;
    // over stays above Acur = 9633332 >> 11 = 4703
    go(65700);
    wr_ok(12'h250, 32'h0002_0642);
    wr_ok(12'h008, 1);
    go(81905);
    desc(over, 2, 5000);
    verdict(ADMIT_BY_U, 0, 14'h00c2, 2, 1, 0, 10100, 18812, 4703);
    go(81915);
    ar_is(2, 9633332);
    go(81918);
    check(m.held_flag(2), "flag of the descriptor in 81905 not set");
    go(81920);
    check(m.held_flag(2) && m.generation() == 2, "commit changed the flag");
    go(81922);
    ar_is(2, 9633332);
    ar_is(2, 12041665);

    // class 3, seen in the second window only, is idle for the whole third window and rises at
    // its first step in the fourth; class 2 holds in the third window once its flag is used
    go(81930);
    ar_is(2, 12041665);
    ar_is(3, 10235415);
    go(98307);
    check(!m.seen_flag(3) && !m.seen_flag(2), "seen flags after the third window");
    ar_is(3, 10235415);
    ar_is(3, 10875128);

    // class 2 rose to 12041665 + (12041665 >> 2) in 98306, so Acur = 15052081 >> 11 = 7349
    desc(over, 2, 8000);
    verdict(ADMIT_BY_U, 0, 14'h00c2, 2, 2, 0, 8000, 7349, 7349);
    go(98321);
    check(!m.held_flag(2), "flag of the descriptor in 98309 set early");
    tick();
    check(m.held_flag(2), "flag of the descriptor in 98309 not set");

    // a seen flag set at the end of the boundary cycle 114687 moves to prev_c with it
    go(114675);
    desc(idle, 4, 100);
    desc(idle, 5, 100);
    void'(m.verdict_q.pop_front());
    void'(m.verdict_q.pop_front());
    go(114688);
    check(m.seen_flag(4) && !m.seen_flag(5), "seen flags set in and after the boundary cycle");
    tick();
    check(m.seen_flag(5), "seen flag set after the boundary cycle");
    go(131072);
    check(!m.seen_flag(4) && m.seen_flag(5), "seen flags one window later");

    // reset clears every flag
    m.reset();
    m.reset();
    for (int c = 0; c < 8; c++)
      check(!m.held_flag(c) && !m.seen_flag(c), $sformatf("flags of class %0d after reset", c));
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");
  endtask

  // read results of entries that are not live; scrub pass every 16 windows of 2^14 cycles, the
  // pass of epoch 16 makes its visits from 311,296 in every idle slot
  task automatic test_read_results();
    bit [63:0] flow_u;
    bit [63:0] flow_p;
    bit [63:0] flow_q;
    bit [63:0] flow_f;

    fresh_model(12);
    flow_u = sig_at(12'h010, 52'h1_0001);
    flow_p = sig_at(12'h020, 52'h2_0002);
    flow_q = sig_at(12'h030, 52'h3_0003);
    flow_f = sig_at(12'h030, 52'h3_0004);

    go(10);
    wr_ok(12'h018, 4);
    wr_ok(12'h100, 14);
    wr_ok(12'h008, 1);

    // U unpinned in class 1, P pinned in class 2 with profile 3, Q pinned and F unpinned in
    // class 5, all in epoch 0 except F
    go(5000);
    desc(flow_u, 1, 100);
    verdict(1, 0, 14'h0010, 1, 0, 0, 100, A_DEFAULT, A_DEFAULT);
    command(5100, flow_p, 32'h132, 3'd1);
    command(5200, flow_q, 32'h105, 3'd1);
    go(6000);
    desc(flow_p, 2, 200);
    verdict(1, 0, 14'h0020, 2, 0, 0, 200, A_DEFAULT, A_DEFAULT);
    go(70000);
    desc(flow_p, 2, 300);
    verdict(1, 0, 14'h0020, 2, 1, 200, 300, 4266664, 1066666);
    go(70010);
    desc(flow_f, 5, 50);
    verdict(1, 0, 14'h1030, 5, 1, 0, 50, 4266664, 1066666);

    // flush of class 5: marker in 80001, visit of set 0 in 80002, the read in 80003, and the
    // visit of set 0x030 in 80051; F is flushed but still valid when read, and invalid after
    go(79990);
    wr_ok(12'h088, 32'h1030_0000);
    go(80000);
    wr_ok(12'h00c, 5);
    tick();
    wr_ok(12'h08c, 6);
    go(80012);
    result_is(32'h1030_0002, 52'h3_0004, 32'h0001_0051, 50, 0);
    command(80100, 64'h0, 32'h0030_0000, 3'd6);
    go(80119);
    result_is(32'h0030_000a, 52'h3_0003, 32'h0001_005f, 0, 0);
    command(80200, 64'h0, 32'h1030_0000, 3'd6);
    go(80219);
    result_is(32'h1030_0002, 52'h3_0004, 32'h0001_0050, 50, 0);

    // U is live in epoch 15 and reported rolled over to it, stale but valid in epoch 16 before
    // the scrub reaches set 0x010 in 311,313, and invalid after
    command(300000, 64'h0, 32'h0010_0000, 3'd6);
    go(300019);
    result_is(32'h0010_000a, 52'h1_0001, 32'h000f_0019, 0, 0);
    command(311290, 64'h0, 32'h0010_0000, 3'd6);
    go(311309);
    result_is(32'h0010_0002, 52'h1_0001, 32'h0000_0011, 100, 0);
    command(312000, 64'h0, 32'h0010_0000, 3'd6);
    go(312019);
    result_is(32'h0010_0002, 52'h1_0001, 32'h0000_0010, 100, 0);

    // the scrub rolled P over to epoch 16 in 311,329; deleted in epoch 17, P reports that record
    command(330000, flow_p, 32'h2, 3'd4);
    go(330019);
    result_is(32'h0020_000a, 52'h2_0002, 32'h0010_0322, 0, 0);
    command(330100, 64'h0, 32'h0020_0000, 3'd6);
    go(330119);
    result_is(32'h0020_0002, 52'h2_0002, 32'h0010_0322, 0, 0);

    // the init sweep of a key change clears every field
    go(340000);
    wr_ok(12'h020, 32'h1111_2222);
    command(344200, 64'h0, 32'h0020_0000, 3'd6);
    go(344219);
    result_is(32'h0020_0002, 52'h0, 32'h0, 0, 0);
    command(344300, 64'h0, 32'h1030_0000, 3'd6);
    go(344319);
    result_is(32'h1030_0002, 52'h0, 32'h0, 0, 0);
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");
  endtask

  // with EPOCH_W = 6 the epoch wraps every 64 windows; the scrub passes of epochs 32 and 0 roll
  // the idle shared record of class 3 and the pinned way 0 of set 0x0bb over, so that 64 windows
  // later both restart instead of adding to the old count
  task automatic test_epoch_wrap();
    bit [63:0] pinned[4];
    bit [63:0] extra;

    fresh_model(6);
    for (int i = 0; i < 4; i++) pinned[i] = sig_at(12'h0bb, 52'h100 + 52'(i));
    extra = sig_at(12'h0bb, 52'h104);

    go(10);
    wr_ok(12'h100, 14);
    wr_ok(12'h008, 1);
    for (int i = 0; i < 4; i++) command(5000 + 100 * i, pinned[i], 32'h103, 3'd1);

    go(70000);
    desc(extra, 3, 10);
    desc(pinned[0], 3, 7);
    verdict(1, 1, 14'd3, 3, 1, 0, 10, 4266664, 1066666);
    verdict(1, 0, 14'h00bb, 3, 1, 0, 7, 4266664, 1066666);

    // epoch 65 starts in 1,114,112
    go(1114200);
    rd(12'h004, 32'h0001_0100);
    desc(extra, 3, 20);
    desc(pinned[0], 3, 5);
    verdict(1, 1, 14'd3, 3, 1, 0, 20, 1066666, 1066666);
    verdict(1, 0, 14'h00bb, 3, 1, 0, 5, 1066666, 1066666);
    check(m.rule_errors == 0, "no descriptor where desc_ready is low");
  endtask

  task automatic test_narrow_epoch();
    fresh_model(6);
    rd(12'h014, 15);
    rd(12'h018, 5);
    wr_err(12'h014, 16);
    wr_err(12'h018, 6);
    wr_ok(12'h018, 5);
    wr_ok(12'h014, 15);
  endtask

  task automatic test_speed();
    bit [63:0] sig;
    fresh_model(12);
    go(4104);
    for (int i = 0; i < 500000; i++) begin
      sig = {32'h5eed_0000, 18'd0, 14'($urandom_range(0, 16383))};
      qdepth[23:0] = 24'($urandom_range(0, 24'h02_0000));
      desc(sig, 3'(i), 14'($urandom_range(64, 1500)));
      void'(m.verdict_q.pop_front());
    end
    check(m.rule_errors == 0 && m.cycle() == 504104, "speed run of 500,000 descriptors");
  endtask

  initial begin
    failures = 0;
    checks = 0;
    m = new(12);
    test_hash();
    test_lfsr();
    test_rollover();
    test_drop_rule();
    test_flow();
    test_slots();
    test_sweeps();
    test_fair_share();
    test_held();
    test_read_results();
    test_epoch_wrap();
    test_narrow_epoch();
    test_speed();
    if (failures == 0) $display("brc_afd_model selftest PASSED (%0d checks)", checks);
    else $display("brc_afd_model selftest FAILED (%0d of %0d checks)", failures, checks);
    if (failures != 0) $fatal(1, "model selftest failed");
    $finish;
  end

endmodule
