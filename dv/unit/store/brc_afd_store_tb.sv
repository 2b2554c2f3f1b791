module brc_afd_store_tb;

  parameter EPOCH_W = 12;

  `include "brc_afd_params.vh"

  // op pipeline from S3 to S8
  localparam NUM_STAGES = 6;
  localparam S3 = 0;
  localparam S6 = 3;
  localparam S7 = 4;
  localparam S8 = 5;

  // age of the youngest update at the S6 check; 4 and more come from memory
  localparam NUM_AGES = 5;

  logic                    clk;
  logic                    rst_n = 1'b0;
  logic                    lk_s3_valid;
  logic [   AFD_SET_W-1:0] lk_s3_set;
  logic [   AFD_ROW_W-1:0] st_s6_row;
  logic [   AFD_CLS_W-1:0] lk_s7_cls;
  logic [  AFD_RATE_W-1:0] st_s7_shared;
  logic                    lk_s7_sh_we;
  logic [  AFD_RATE_W-1:0] lk_s7_sh_rate;
  logic [AFD_NUM_WAYS-1:0] lk_s8_we;
  logic [   AFD_SET_W-1:0] lk_s8_set;
  logic [   AFD_ROW_W-1:0] lk_s8_row;

  brc_afd_store #(
      .EPOCH_W(EPOCH_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lk_s3_valid  (lk_s3_valid),
      .lk_s3_set    (lk_s3_set),
      .st_s6_row    (st_s6_row),
      .lk_s7_cls    (lk_s7_cls),
      .st_s7_shared (st_s7_shared),
      .lk_s7_sh_we  (lk_s7_sh_we),
      .lk_s7_sh_rate(lk_s7_sh_rate),
      .lk_s8_we     (lk_s8_we),
      .lk_s8_set    (lk_s8_set),
      .lk_s8_row    (lk_s8_row)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // reference table, known once a way has been written
  logic   [ AFD_ENTRY_W-1:0] ref_entry       [AFD_NUM_SETS] [AFD_NUM_WAYS];
  bit                        ref_known       [AFD_NUM_SETS] [AFD_NUM_WAYS];
  longint                    ref_time        [AFD_NUM_SETS] [AFD_NUM_WAYS];
  logic   [  AFD_RATE_W-1:0] ref_shared      [ AFD_NUM_CLS];

  // ops in flight
  bit                        op_valid        [  NUM_STAGES];
  logic   [   AFD_SET_W-1:0] op_set          [  NUM_STAGES];
  logic   [AFD_NUM_WAYS-1:0] op_we           [  NUM_STAGES];

  // traffic mode
  int                        mode_hot;
  logic   [   AFD_SET_W-1:0] mode_set        [           4];
  int                        mode_valid_pct;
  int                        mode_we;
  int                        mode_way;
  int                        mode_shared_pct;

  longint                    cycle;
  longint                    checks;
  longint                    errors;
  longint                    age_count       [    NUM_AGES];
  longint                    shared_checks;
  int                        seed;
  int                        run_cycles;

  function automatic logic [AFD_ROW_W-1:0] random_row();
    logic [AFD_ROW_W-1:0] row;
    for (int i = 0; i < AFD_ROW_W; i += 32) begin
      row = {row[AFD_ROW_W-33:0], $urandom};
    end
    return row;
  endfunction

  function automatic logic [AFD_RATE_W-1:0] random_rate();
    logic [AFD_RATE_W-1:0] rate;
    for (int i = 0; i < AFD_RATE_W; i += 32) begin
      rate = {rate[AFD_RATE_W-33:0], $urandom};
    end
    return rate;
  endfunction

  // hot sets collide in the location register file rows and macro halves
  task automatic new_mode();
    int pick;
    mode_hot = $urandom_range(0, 4);
    mode_set[0] = AFD_SET_W'($urandom);
    for (int i = 1; i < 4; i++) begin
      pick = $urandom_range(0, 4);
      case (pick)
        0: mode_set[i] = mode_set[0] ^ AFD_SET_W'(1);
        1: mode_set[i] = mode_set[0] ^ AFD_SET_W'(16);
        2: mode_set[i] = mode_set[0] ^ AFD_SET_W'(2048);
        3: mode_set[i] = mode_set[0] + AFD_SET_W'(i);
        default: mode_set[i] = AFD_SET_W'($urandom);
      endcase
    end
    case ($urandom_range(
        0, 4
    ))
      0, 1: mode_valid_pct = 100;
      2: mode_valid_pct = 90;
      3: mode_valid_pct = 60;
      default: mode_valid_pct = 30;
    endcase
    mode_we = $urandom_range(0, 5);
    mode_way = $urandom_range(0, AFD_NUM_WAYS - 1);
    mode_shared_pct = $urandom_range(0, 100);
  endtask

  function automatic logic [AFD_NUM_WAYS-1:0] random_we();
    logic [AFD_NUM_WAYS-1:0] we;
    case (mode_we)
      0: we = AFD_NUM_WAYS'($urandom);
      1: we = '1;
      2: we = AFD_NUM_WAYS'(1) << $urandom_range(0, AFD_NUM_WAYS - 1);
      3: we = AFD_NUM_WAYS'(1) << mode_way;
      4: we = ($urandom_range(0, 9) == 0) ? AFD_NUM_WAYS'($urandom) : '0;
      default: we = ($urandom_range(0, 1) == 0) ? AFD_NUM_WAYS'(1) << mode_way : '0;
    endcase
    return we;
  endfunction

  function automatic logic [AFD_SET_W-1:0] random_set();
    if (mode_hot == 0) begin
      return AFD_SET_W'($urandom);
    end
    return mode_set[$urandom_range(0, mode_hot-1)];
  endfunction

  // checks of cycle t, done at its falling edge once outputs have settled
  task automatic check_cycle();
    int age;
    logic [AFD_SET_W-1:0] set;
    if (!rst_n) begin
      return;
    end

    // the op at S8 updates the table in this cycle
    if (op_valid[S8]) begin
      for (int way = 0; way < AFD_NUM_WAYS; way++) begin
        if (op_we[S8][way]) begin
          ref_entry[op_set[S8]][way] = lk_s8_row[way*AFD_ENTRY_W+:AFD_ENTRY_W];
          ref_known[op_set[S8]][way] = 1'b1;
          ref_time[op_set[S8]][way]  = cycle;
        end
      end
    end

    // the op at S6 sees every update up to and including that one
    if (op_valid[S6]) begin
      set = op_set[S6];
      for (int way = 0; way < AFD_NUM_WAYS; way++) begin
        if (ref_known[set][way]) begin
          checks++;
          age = (cycle - ref_time[set][way] >= NUM_AGES - 1) ? NUM_AGES - 1 :
              int'(cycle - ref_time[set][way]);
          age_count[age]++;
          if (st_s6_row[way*AFD_ENTRY_W+:AFD_ENTRY_W] !== ref_entry[set][way]) begin
            errors++;
            if (errors <= 10) begin
              $display("[%0d] mismatch: set %0d way %0d age %0d got %h expected %h", cycle, set,
                       way, age, st_s6_row[way*AFD_ENTRY_W+:AFD_ENTRY_W], ref_entry[set][way]);
            end
          end
        end
      end
    end

    // shared record of the class at S7, then its write
    shared_checks++;
    if (st_s7_shared !== ref_shared[lk_s7_cls]) begin
      errors++;
      if (errors <= 10) begin
        $display("[%0d] mismatch: shared record %0d got %h expected %h", cycle, lk_s7_cls,
                 st_s7_shared, ref_shared[lk_s7_cls]);
      end
    end
    if (lk_s7_sh_we) begin
      ref_shared[lk_s7_cls] = lk_s7_sh_rate;
    end
  endtask

  // advance the pipeline at the rising edge and drive the next cycle
  task automatic drive_cycle(input bit new_valid, input logic [AFD_SET_W-1:0] new_set,
                             input logic [AFD_NUM_WAYS-1:0] new_we);
    for (int stage = NUM_STAGES - 1; stage > 0; stage--) begin
      op_valid[stage] = op_valid[stage-1];
      op_set[stage]   = op_set[stage-1];
      op_we[stage]    = op_we[stage-1];
    end
    op_valid[S3] = new_valid && rst_n;
    op_set[S3]   = new_set;
    op_we[S3]    = new_valid ? new_we : '0;

    // idle slots carry junk on every qualified field
    lk_s3_valid   <= op_valid[S3];
    lk_s3_set     <= op_valid[S3] ? op_set[S3] : AFD_SET_W'($urandom);
    lk_s8_we      <= op_valid[S8] ? op_we[S8] : '0;
    lk_s8_set     <= (op_valid[S8] && op_we[S8] != '0) ? op_set[S8] : AFD_SET_W'($urandom);
    lk_s8_row     <= random_row();
    lk_s7_cls     <= AFD_CLS_W'($urandom);
    lk_s7_sh_we   <= rst_n && ($urandom_range(0, 99) < mode_shared_pct);
    lk_s7_sh_rate <= random_rate();
  endtask

  task automatic step(input bit new_valid, input logic [AFD_SET_W-1:0] new_set,
                      input logic [AFD_NUM_WAYS-1:0] new_we);
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    cycle++;
    drive_cycle(new_valid, new_set, new_we);
  endtask

  task automatic random_step();
    bit valid;
    valid = ($urandom_range(0, 99) < mode_valid_pct);
    step(valid, random_set(), random_we());
  endtask

  // reset in mid-traffic: ops in flight are dropped, the memories keep
  // their contents and so does the reference
  task automatic reset_pulse();
    @(negedge clk);
    check_cycle();
    @(posedge clk);
    cycle++;
    rst_n <= 1'b0;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      op_valid[stage] = 1'b0;
    end
    lk_s3_valid <= 1'b0;
    lk_s8_we    <= '0;
    lk_s7_sh_we <= 1'b0;
    repeat (3) begin
      @(posedge clk);
      cycle++;
    end
    rst_n <= 1'b1;
    for (int cls = 0; cls < AFD_NUM_CLS; cls++) begin
      ref_shared[cls] = '0;
    end
  endtask

  task automatic run_random(input int length, input int reset_at);
    int left;
    left = 0;
    for (int i = 0; i < length; i++) begin
      if (left == 0) begin
        new_mode();
        left = $urandom_range(32, 1024);
      end
      left--;
      if (i == reset_at) begin
        reset_pulse();
      end
      random_step();
    end
  endtask

  initial begin
    int known;
    bit failed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 200000;
    end
    void'($urandom(seed));

    for (int set = 0; set < AFD_NUM_SETS; set++) begin
      for (int way = 0; way < AFD_NUM_WAYS; way++) begin
        ref_known[set][way] = 1'b0;
      end
    end
    for (int cls = 0; cls < AFD_NUM_CLS; cls++) begin
      ref_shared[cls] = '0;
    end
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      op_valid[stage] = 1'b0;
    end
    for (int age = 0; age < NUM_AGES; age++) begin
      age_count[age] = 0;
    end
    cycle = 0;
    checks = 0;
    errors = 0;
    shared_checks = 0;
    mode_shared_pct = 0;
    lk_s3_valid = 1'b0;
    lk_s3_set = '0;
    lk_s7_cls = '0;
    lk_s7_sh_we = 1'b0;
    lk_s7_sh_rate = '0;
    lk_s8_we = '0;
    lk_s8_set = '0;
    lk_s8_row = '0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // from random memory contents, only ways written since are checked
    run_random(6000, 3000);

    // init sweep: every way of every set, in consecutive cycles
    mode_shared_pct = 50;
    for (int set = 0; set < AFD_NUM_SETS; set++) begin
      step(1'b1, AFD_SET_W'(set), '1);
    end
    repeat (NUM_STAGES) step(1'b0, '0, '0);
    known = 0;
    for (int set = 0; set < AFD_NUM_SETS; set++) begin
      for (int way = 0; way < AFD_NUM_WAYS; way++) begin
        known += int'(ref_known[set][way]);
      end
    end

    run_random(run_cycles, $urandom_range(run_cycles / 4, 3 * run_cycles / 4));
    repeat (NUM_STAGES + 2) step(1'b0, '0, '0);

    $display("seed %0d, %0d cycles, %0d way checks, %0d shared checks", seed, cycle, checks,
             shared_checks);
    for (int age = 0; age < NUM_AGES; age++) begin
      $display("youngest update %0d%0s cycles old: %0d checks", age,
               (age == NUM_AGES - 1) ? "+" : " ", age_count[age]);
    end
    $display("checker failures: %0d", u_dut.u_store_chk.fail_count);

    failed = (errors != 0) || (u_dut.u_store_chk.fail_count != 0);
    if (known != AFD_NUM_SETS * AFD_NUM_WAYS) begin
      $display("error: init sweep left %0d ways unwritten", AFD_NUM_SETS * AFD_NUM_WAYS - known);
      failed = 1'b1;
    end
    for (int age = 0; age < NUM_AGES; age++) begin
      if (age_count[age] == 0) begin
        $display("error: no check with the youngest update %0d cycles old", age);
        failed = 1'b1;
      end
    end
    if (failed) begin
      $fatal(1, "FAILED: %0d mismatches", errors);
    end
    $display("PASSED");
    $finish;
  end

endmodule
