`timescale 1ns / 10ps

module brc_afd_gate_tb;

  localparam RESET_CYCLES = 4;
  localparam INIT_VISITS = 4104;
  localparam LATENCY = 13;
  localparam XSTART_TAIL = 40;
  localparam ID_VALUE = 32'hafd00100;
  localparam ID_ADDR = 12'h000;
  localparam PROBE_SIG = 64'h0123456789abcdef;
  localparam PROBE_CLASS = 3'd5;
  localparam PROBE_LEN = 14'd1500;

  reg          clk;
  reg          rst_n;
  reg          desc_valid;
  wire         desc_ready;
  reg  [ 63:0] desc_sig;
  reg  [  2:0] desc_class;
  reg  [ 13:0] desc_len;
  wire         vrd_valid;
  reg          vrd_ready;
  wire         vrd_admit;
  wire         vrd_shared;
  wire [ 13:0] vrd_flow;
  wire [  2:0] vrd_class;
  wire [  7:0] vrd_gen;
  reg  [191:0] q_depth;
  reg          apb_psel;
  reg          apb_penable;
  reg          apb_pwrite;
  reg  [ 11:0] apb_paddr;
  reg  [ 31:0] apb_pwdata;
  reg  [  3:0] apb_pstrb;
  reg  [  2:0] apb_pprot;
  wire [ 31:0] apb_prdata;
  wire         apb_pready;
  wire         apb_pslverr;

  brc_afd_top dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .desc_valid (desc_valid),
      .desc_ready (desc_ready),
      .desc_sig   (desc_sig),
      .desc_class (desc_class),
      .desc_len   (desc_len),
      .vrd_valid  (vrd_valid),
      .vrd_ready  (vrd_ready),
      .vrd_admit  (vrd_admit),
      .vrd_shared (vrd_shared),
      .vrd_flow   (vrd_flow),
      .vrd_class  (vrd_class),
      .vrd_gen    (vrd_gen),
      .q_depth    (q_depth),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  // the clock rises at 10k+5; inputs of cycle k are applied at 10k+6 and its outputs are sampled
  // at 10k+13, so every value is settled in the zero-delay netlist
  initial clk = 1'b0;
  always #5 clk = ~clk;

  integer cycle;
  integer errors;
  integer checked_verdicts;
  integer checked_accesses;

  // progress of the long runs
  always @(posedge clk) begin
    if (cycle % 1000 == 0 && cycle != 0) $display("cycle %0d", cycle);
  end

  // macro pins, counted from the cycle after the one in which reset is asserted
  reg     macro_check;
  integer macro_x_count;
  integer macro_x_first;
  integer collisions;

  task macro_pin_x;
    begin
      if (macro_check) begin
        if (macro_x_count == 0) macro_x_first = cycle;
        macro_x_count = macro_x_count + 1;
      end
    end
  endtask

  task macro_collision;
    begin
      collisions = collisions + 1;
    end
  endtask

  task report_macros;
    begin
      $display("macro pins: %0d unknown control pin events, %0d same-row read and write edges",
               macro_x_count, collisions);
      if (macro_x_count != 0) begin
        $display("ERROR macro control pin unknown, first in cycle %0d", macro_x_first);
        errors = errors + 1;
      end
    end
  endtask

  task finish_failed;
    begin
      report_macros;
      $display("GATES FAILED at cycle %0d", cycle);
      $fatal(1, "gate-level test failed");
    end
  endtask

  task finish_passed;
    begin
      report_macros;
      if (errors != 0) begin
        $display("GATES FAILED at cycle %0d", cycle);
        $fatal(1, "gate-level test failed");
      end
      $display("GATES PASSED");
      $finish;
    end
  endtask

  // netlist test: stimulus and expected outputs per cycle from the case files
  reg     [8*512:1] stim_path;
  reg     [8*512:1] expect_path;
  reg     [8*1024:1] line;
  integer stim_fd;
  integer expect_fd;
  integer fields;
  integer file_cycle;

  reg          exp_desc_ready;
  reg          exp_vrd_valid;
  reg          exp_vrd_admit;
  reg          exp_vrd_shared;
  reg  [ 13:0] exp_vrd_flow;
  reg  [  2:0] exp_vrd_class;
  reg  [  7:0] exp_vrd_gen;
  reg          exp_apb_pready;
  reg          exp_apb_pslverr;
  reg  [ 31:0] exp_apb_prdata;
  reg  [ 31:0] exp_apb_mask;
  reg  [8*1024:1] stim_line;

  task compare_bit(input [8*16:1] name, input expected, input seen);
    begin
      if (seen !== expected) begin
        $display("ERROR cycle %0d %0s: expected %b, seen %b", cycle, name, expected, seen);
        errors = errors + 1;
      end
    end
  endtask

  task compare_field(input [8*16:1] name, input [31:0] expected, input [31:0] seen,
                     input [31:0] mask);
    begin
      if ((^(seen & mask) === 1'bx) || ((seen & mask) !== (expected & mask))) begin
        $display("ERROR cycle %0d %0s: expected %h, seen %h under %h", cycle, name, expected, seen,
                 mask);
        errors = errors + 1;
      end
    end
  endtask

  task read_stimulus;
    begin
      if ($fgets(stim_line, stim_fd) == 0) begin
        $display("case ended after %0d cycles: %0d verdicts and %0d register accesses compared",
                 cycle, checked_verdicts, checked_accesses);
        if ($fgets(line, expect_fd) != 0) begin
          $display("ERROR expected-output file is longer than the stimulus file");
          finish_failed;
        end
        finish_passed;
      end
      fields = $sscanf(stim_line, "%d %h %h %h %h %h %h %h %h %h %h %h %h %h %h", file_cycle,
                       rst_n, desc_valid, desc_sig, desc_class, desc_len, vrd_ready, q_depth,
                       apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb,
                       apb_pprot);
      if (fields != 15 || file_cycle != cycle) begin
        $display("ERROR stimulus line of cycle %0d not parsed: %0s", cycle, stim_line);
        finish_failed;
      end
    end
  endtask

  task check_expected;
    begin
      if ($fgets(line, expect_fd) == 0) begin
        $display("ERROR expected-output file ends before cycle %0d", cycle);
        finish_failed;
      end
      fields = $sscanf(line, "%d %h %h %h %h %h %h %h %h %h %h %h", file_cycle, exp_desc_ready,
                       exp_vrd_valid, exp_vrd_admit, exp_vrd_shared, exp_vrd_flow, exp_vrd_class,
                       exp_vrd_gen, exp_apb_pready, exp_apb_pslverr, exp_apb_prdata,
                       exp_apb_mask);
      if (fields != 12 || file_cycle != cycle) begin
        $display("ERROR expected-output line of cycle %0d not parsed: %0s", cycle, line);
        finish_failed;
      end

      compare_bit("desc_ready", exp_desc_ready, desc_ready);
      compare_bit("vrd_valid", exp_vrd_valid, vrd_valid);
      compare_bit("apb_pready", exp_apb_pready, apb_pready);
      compare_bit("apb_pslverr", exp_apb_pslverr, apb_pslverr);
      if (exp_vrd_valid) begin
        compare_bit("vrd_admit", exp_vrd_admit, vrd_admit);
        compare_bit("vrd_shared", exp_vrd_shared, vrd_shared);
        compare_field("vrd_flow", exp_vrd_flow, vrd_flow, 32'h3fff);
        compare_field("vrd_class", exp_vrd_class, vrd_class, 32'h7);
        compare_field("vrd_gen", exp_vrd_gen, vrd_gen, 32'hff);
        if (vrd_ready) checked_verdicts = checked_verdicts + 1;
      end
      if (exp_apb_pready) begin
        compare_field("apb_prdata", exp_apb_prdata, apb_prdata, exp_apb_mask);
        checked_accesses = checked_accesses + 1;
      end

      if (errors != 0) begin
        $display("stimulus: %0s", stim_line);
        $display("expected: %0s", line);
        $display("seen:     %0d %b %b %b %b %h %h %h %b %b %h", cycle, desc_ready, vrd_valid,
                 vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen, apb_pready, apb_pslverr,
                 apb_prdata);
        finish_failed;
      end
    end
  endtask

  task run_case;
    begin
      stim_fd = $fopen(stim_path, "r");
      expect_fd = $fopen(expect_path, "r");
      if (stim_fd == 0 || expect_fd == 0) begin
        $display("ERROR cannot open the case files %0s and %0s", stim_path, expect_path);
        finish_failed;
      end

      // one header line each
      if ($fgets(line, stim_fd) == 0 || $fgets(line, expect_fd) == 0) begin
        $display("ERROR empty case file");
        finish_failed;
      end

      @(posedge clk);
      forever begin
        #1 read_stimulus;
        if (cycle == 1) macro_check = 1'b1;
        #7 check_expected;
        @(posedge clk);
        cycle = cycle + 1;
      end
    end
  endtask

  // X-start test: every control output known from the first cycle of reset, desc_ready high
  // first in T0 + 4,104, an access served from T0 and a descriptor offered from T0
  integer t0;
  integer x_errors;
  integer data_x_cycles;
  integer data_x_first;
  integer ready_first;
  integer accept_cycle;
  integer verdict_cycle;
  reg     accepted;
  reg     [26:0] first_verdict;

  task check_known(input [8*16:1] name, input value);
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        if (x_errors < 20) $display("ERROR cycle %0d %0s unknown", cycle, name);
        x_errors = x_errors + 1;
      end
    end
  endtask

  task xstart_drive;
    begin
      rst_n = (cycle >= RESET_CYCLES);
      desc_valid = (cycle >= t0) && !accepted;
      desc_sig = PROBE_SIG;
      desc_class = PROBE_CLASS;
      desc_len = PROBE_LEN;
      vrd_ready = 1'b1;
      q_depth = 192'd0;
      apb_psel = (cycle == t0) || (cycle == t0 + 1);
      apb_penable = (cycle == t0 + 1);
      apb_pwrite = 1'b0;
      apb_paddr = ID_ADDR;
      apb_pwdata = 32'd0;
      apb_pstrb = 4'd0;
      apb_pprot = 3'd0;
    end
  endtask

  task xstart_check;
    begin
      check_known("desc_ready", desc_ready);
      check_known("vrd_valid", vrd_valid);
      check_known("apb_pready", apb_pready);
      check_known("apb_pslverr", apb_pslverr);

      // data outputs are qualified by their valid, so they are counted here and checked with it
      if (^{vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen, apb_prdata} === 1'bx) begin
        if (data_x_cycles == 0) data_x_first = cycle;
        data_x_cycles = data_x_cycles + 1;
      end

      if (cycle < t0 && (desc_ready !== 1'b0 || vrd_valid !== 1'b0 || apb_pready !== 1'b0 ||
                         apb_pslverr !== 1'b0)) begin
        $display("ERROR cycle %0d: output high in reset", cycle);
        errors = errors + 1;
      end

      if (desc_ready === 1'b1 && ready_first < 0) ready_first = cycle;
      if (desc_valid && desc_ready === 1'b1 && !accepted) begin
        accepted = 1'b1;
        accept_cycle = cycle;
      end

      if (cycle == t0 + 2) begin
        if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata !== ID_VALUE) begin
          $display("ERROR cycle %0d: ID read returned pready %b pslverr %b data %h", cycle,
                   apb_pready, apb_pslverr, apb_prdata);
          errors = errors + 1;
        end
      end else if (apb_pready === 1'b1) begin
        $display("ERROR cycle %0d: apb_pready outside the access", cycle);
        errors = errors + 1;
      end

      if (vrd_valid === 1'b1) begin
        if (verdict_cycle < 0) begin
          verdict_cycle = cycle;
          first_verdict = {vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen};
        end
        if (^{vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen} === 1'bx ||
            vrd_admit !== 1'b1 || vrd_shared !== 1'b0 || vrd_class !== PROBE_CLASS ||
            vrd_gen !== 8'd0) begin
          $display("ERROR cycle %0d: verdict admit %b shared %b flow %h class %h gen %h", cycle,
                   vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen);
          errors = errors + 1;
        end
      end
    end
  endtask

  task run_xstart;
    begin
      // rst_n is first sampled high by the edge that starts cycle RESET_CYCLES + 1, and the
      // two-flop synchronizer adds one cycle
      t0 = RESET_CYCLES + 2;
      ready_first = -1;
      accept_cycle = -1;
      verdict_cycle = -1;
      accepted = 1'b0;
      x_errors = 0;
      data_x_cycles = 0;

      @(posedge clk);
      while (cycle < t0 + INIT_VISITS + LATENCY + XSTART_TAIL) begin
        #1 xstart_drive;
        if (cycle == 1) macro_check = 1'b1;
        #7 xstart_check;
        @(posedge clk);
        cycle = cycle + 1;
      end

      $display("reset in cycles 0 to %0d, T0 = %0d", RESET_CYCLES - 1, t0);
      $display("desc_ready first high in cycle %0d (T0 + %0d), expected T0 + %0d", ready_first,
               ready_first - t0, INIT_VISITS);
      $display("descriptor accepted in cycle %0d, verdict offered in cycle %0d", accept_cycle,
               verdict_cycle);
      $display("first verdict: admit %b shared %b flow %h class %h gen %h", first_verdict[26],
               first_verdict[25], first_verdict[24:11], first_verdict[10:8], first_verdict[7:0]);
      $display("control outputs unknown in %0d samples of cycles 0 to %0d", x_errors, cycle - 1);
      if (data_x_cycles == 0) $display("data outputs known in every cycle");
      else
        $display("data outputs unknown in %0d cycles, first in cycle %0d", data_x_cycles,
                 data_x_first);

      if (x_errors != 0) begin
        $display("ERROR %0d control output samples unknown", x_errors);
        errors = errors + 1;
      end
      if (ready_first != t0 + INIT_VISITS) begin
        $display("ERROR desc_ready first high in cycle %0d, expected %0d", ready_first,
                 t0 + INIT_VISITS);
        errors = errors + 1;
      end
      if (accept_cycle != t0 + INIT_VISITS || verdict_cycle != accept_cycle + LATENCY) begin
        $display("ERROR descriptor accepted in %0d and verdict in %0d, expected %0d and %0d",
                 accept_cycle, verdict_cycle, t0 + INIT_VISITS, t0 + INIT_VISITS + LATENCY);
        errors = errors + 1;
      end
      if (errors != 0) finish_failed;
      finish_passed;
    end
  endtask

  // X start with traffic: after the init sweep the queue depths of classes 0 and 1 are held full
  // and then dropped to zero, so that both AR step down. Class 0 is offered a descriptor every 16
  // cycles. Class 1 stays idle until late in the run, so its AR must rise again below QMIN, and
  // its descriptors then take that AR. AR_STATUS of the two classes is read in turn every 500
  // cycles.
  localparam DEPTH_HIGH_FROM = 200;
  localparam DEPTH_HIGH_TO = 6000;
  localparam DEPTH_RUN = 16000;
  localparam DEPTH_IDLE_TO = 14000;
  localparam DEPTH_OFFER_GAP = 16;
  localparam DEPTH_READ_GAP = 500;
  localparam DEPTH_FLOWS = 64;
  localparam AR_STATUS_ADDR = 12'h0c0;
  localparam [23:0] AR_MAX_RESET = 24'h823555;

  integer depth_offers;
  integer depth_verdicts;
  integer depth_reads;
  integer depth_ar_low;
  integer depth_idle_min;
  integer depth_idle_last;
  integer depth_unknown;

  task xdepth_drive;
    integer since;
    begin
      since = cycle - (t0 + INIT_VISITS);
      rst_n = (cycle >= RESET_CYCLES);
      if (since >= 0 && since % DEPTH_OFFER_GAP == 0 && !desc_valid) begin
        desc_valid = 1'b1;
        desc_sig = PROBE_SIG + ((since / DEPTH_OFFER_GAP) % DEPTH_FLOWS);
        desc_class = (since < DEPTH_IDLE_TO) ? 3'd0 : 3'd1;
      end
      desc_len = PROBE_LEN;
      vrd_ready = 1'b1;
      q_depth = (since >= DEPTH_HIGH_FROM && since < DEPTH_HIGH_TO) ?
          {144'd0, 24'hffffff, 24'hffffff} : 192'd0;
      apb_psel = (since >= 0) && (since % DEPTH_READ_GAP < 2);
      apb_penable = (since >= 0) && (since % DEPTH_READ_GAP == 1);
      apb_pwrite = 1'b0;
      apb_paddr = AR_STATUS_ADDR + 12'd4 * ((since / DEPTH_READ_GAP) % 2);
      apb_pwdata = 32'd0;
      apb_pstrb = 4'd0;
      apb_pprot = 3'd0;
    end
  endtask

  task xdepth_check;
    integer since;
    begin
      since = cycle - (t0 + INIT_VISITS);
      check_known("desc_ready", desc_ready);
      check_known("vrd_valid", vrd_valid);
      check_known("apb_pready", apb_pready);
      check_known("apb_pslverr", apb_pslverr);

      if (desc_valid && desc_ready === 1'b1) depth_offers = depth_offers + 1;

      if (vrd_valid === 1'b1) begin
        depth_verdicts = depth_verdicts + 1;
        if (^{vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen} === 1'bx) begin
          if (depth_unknown < 20)
            $display("ERROR cycle %0d: verdict admit %b shared %b flow %h class %h gen %h", cycle,
                     vrd_admit, vrd_shared, vrd_flow, vrd_class, vrd_gen);
          depth_unknown = depth_unknown + 1;
        end
      end

      if (since >= 0 && since % DEPTH_READ_GAP == 2) begin
        depth_reads = depth_reads + 1;
        if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || ^apb_prdata === 1'bx) begin
          $display("ERROR cycle %0d: AR_STATUS read returned pready %b pslverr %b data %h", cycle,
                   apb_pready, apb_pslverr, apb_prdata);
          depth_unknown = depth_unknown + 1;
        end else begin
          $display("cycle %0d: AR of class %0d %h", cycle, (since / DEPTH_READ_GAP) % 2,
                   apb_prdata[23:0]);
          if (apb_prdata[23:0] < AR_MAX_RESET) depth_ar_low = depth_ar_low + 1;
          if ((since / DEPTH_READ_GAP) % 2 == 1 && since < DEPTH_IDLE_TO) begin
            if (apb_prdata[23:0] < depth_idle_min) depth_idle_min = apb_prdata[23:0];
            depth_idle_last = apb_prdata[23:0];
          end
        end
      end else if (apb_pready === 1'b1) begin
        $display("ERROR cycle %0d: apb_pready outside the access", cycle);
        errors = errors + 1;
      end
    end
  endtask

  task run_xdepth;
    begin
      t0 = RESET_CYCLES + 2;
      x_errors = 0;
      desc_valid = 1'b0;
      desc_sig = PROBE_SIG;
      desc_class = 3'd0;
      depth_offers = 0;
      depth_verdicts = 0;
      depth_reads = 0;
      depth_ar_low = 0;
      depth_idle_min = AR_MAX_RESET;
      depth_idle_last = 0;
      depth_unknown = 0;

      @(posedge clk);
      while (cycle < t0 + INIT_VISITS + DEPTH_RUN) begin
        #1 xdepth_drive;
        if (cycle == 1) macro_check = 1'b1;
        #7 xdepth_check;
        @(posedge clk);
        if (desc_valid && desc_ready === 1'b1) desc_valid = 1'b0;
        cycle = cycle + 1;
      end

      $display("reset in cycles 0 to %0d, T0 = %0d, depth full from T0 + %0d to T0 + %0d", RESET_CYCLES - 1,
               t0, INIT_VISITS + DEPTH_HIGH_FROM, INIT_VISITS + DEPTH_HIGH_TO);
      $display("%0d descriptors accepted, %0d verdicts and %0d AR reads, AR below ARMAX in %0d reads",
               depth_offers, depth_verdicts, depth_reads, depth_ar_low);
      $display("control outputs unknown in %0d samples, verdicts or read data unknown in %0d",
               x_errors, depth_unknown);

      if (x_errors != 0 || depth_unknown != 0) errors = errors + 1;

      // the depth swing must have moved AR, or the run says nothing about the step
      $display("AR of the idle class fell to %h and was %h at its last idle read", depth_idle_min,
               depth_idle_last);
      if (depth_verdicts + LATENCY < depth_offers || depth_offers < DEPTH_RUN / DEPTH_OFFER_GAP / 2 ||
          depth_ar_low == 0 || depth_idle_last <= depth_idle_min) begin
        $display("ERROR the run gave %0d verdicts, AR below ARMAX in %0d reads, and the idle class",
                 depth_verdicts, depth_ar_low);
        $display("ERROR must end its idle span with AR above its lowest read");
        errors = errors + 1;
      end
      if (errors != 0) finish_failed;
      finish_passed;
    end
  endtask

  // waveform of the units' ports from a given cycle on, for debugging
  integer dump_from;

  initial begin
    if ($value$plusargs("dumpfrom=%d", dump_from)) begin
      wait (cycle == dump_from);
      $dumpfile("gates.vcd");
      $dumpvars(1, dut);
      $dumpvars(1, dut.u_lookup);
      $dumpvars(1, dut.u_store);
      $dumpvars(1, dut.u_decide);
      $dumpvars(1, dut.u_sched);
      $dumpvars(1, dut.u_lookup.u_update);
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    checked_verdicts = 0;
    checked_accesses = 0;
    macro_check = 1'b0;
    macro_x_count = 0;
    collisions = 0;

    if ($test$plusargs("xstart")) begin
      run_xstart;
    end else if ($test$plusargs("xdepth")) begin
      run_xdepth;
    end else if ($value$plusargs("stim=%s", stim_path) &&
                 $value$plusargs("expect=%s", expect_path)) begin
      run_case;
    end else begin
      $display("ERROR give +xstart, +xdepth, or +stim=FILE and +expect=FILE");
      finish_failed;
    end
  end

endmodule
