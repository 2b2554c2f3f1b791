module brc_afd_sched_chk #(
    parameter EPOCH_W = 12
) (
    input logic clk,
    input logic rst_n,
    input logic desc_valid,
    input logic desc_ready,
    input logic dec_vrd_pop,
    input logic [30:0] cfg_seed,
    input logic cfg_seed_load,
    input logic cfg_init_req,
    input logic [3:0] cfg_scrub_shift,
    input logic cfg_cmd_req,
    input logic cfg_flush_req,
    input logic [2:0] cfg_flush_cls,
    input logic cfg_bank,
    input logic [7:0] cfg_gen,
    input logic [31:0] cfg_dprof,
    input logic [31:0] cfg_sprof,
    input logic [EPOCH_W-1:0] mtr_epoch,
    input logic mtr_boundary,
    input logic [2:0] mtr_kc,
    input logic [2:0] mtr_kp,
    input logic [191:0] fs_ar,
    input logic [160+EPOCH_W:0] sch_op_s1,
    input logic sch_init_start,
    input logic sch_init_busy,
    input logic sch_flush_busy,
    input logic sch_scrub_active,
    input logic [5:0] sch_outstanding,
    input logic [30:0] sch_lfsr,
    input logic [12:0] sch_init_index,
    input logic [12:0] sch_scrub_index,
    input logic [EPOCH_W-1:0] sch_scrub_epoch,
    input logic [3:0] sch_scrub_shift,
    input logic sch_scrub_start,
    input logic sch_scrub_late,
    input logic sch_flush_run,
    input logic [4:0] take_s0
);

  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"

  localparam int LastVisit = AFD_SWEEP_VISITS - 1;

  // taps of x^31 + x^26 + x^22 + x^21 + x^15 + x^7 + x^5 + x^3 + 1, sixteen steps per leap
  function automatic logic [30:0] leap(input logic [30:0] state);
    logic [30:0] next = state;
    for (int step = 0; step < 16; step++) begin
      next = {next[29:0], ^(next & 31'h4A80_8310)};
    end
    return next;
  endfunction

  wire [3:0] kind_s1 = sch_op_s1[AFD_OP_KIND+:AFD_OPK_W];
  wire [63:0] sig_s1 = sch_op_s1[AFD_OP_SIG+:AFD_SIG_W];
  wire [2:0] cls_s1 = sch_op_s1[AFD_OP_CLS+:AFD_CLS_W];
  wire [13:0] len_s1 = sch_op_s1[AFD_OP_LEN+:AFD_LEN_W];
  wire [7:0] fmark_s1 = sch_op_s1[AFD_OP_FMARK+:AFD_NUM_CLS];
  wire [15:0] lfsr_s1 = sch_op_s1[AFD_OP_LFSR+:AFD_LFSR_W];

  wire accept = desc_valid & desc_ready;
  wire is_cmd_s1 = kind_s1 >= AFD_OPK_INSTALL && kind_s1 <= AFD_OPK_READ;
  wire is_init_s1 = kind_s1 == AFD_OPK_INIT_SET || kind_s1 == AFD_OPK_INIT_SHARED;
  wire is_set_visit_s1 = kind_s1 == AFD_OPK_INIT_SET || kind_s1 == AFD_OPK_FLUSH_SET ||
      kind_s1 == AFD_OPK_SCRUB_SET;
  wire is_shared_visit_s1 = kind_s1 == AFD_OPK_INIT_SHARED || kind_s1 == AFD_OPK_SCRUB_SHARED;
  wire [12:0] init_visit_s1 = (kind_s1 == AFD_OPK_INIT_SHARED) ? (13'd4096 + {10'd0, cls_s1}) :
      {1'b0, sig_s1[11:0]};

  // disable iff samples the asynchronous reset in the clock domain
  // verilator lint_off SYNCASYNCNET

  // reference state kept apart from the design
  int outstanding;
  logic first_cycle;
  logic [30:0] lfsr_model;
  logic [7:0] marks_model;
  logic [15:0] lfsr_expect_s1;
  int cmd_age;
  int mark_age;
  int cmd_limit;
  logic cmd_waiting;
  logic mark_waiting;

  wire [30:0] lfsr_now = (first_cycle || cfg_seed_load) ? cfg_seed : lfsr_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
      first_cycle <= 1'b1;
      lfsr_model <= 31'h0;
      lfsr_expect_s1 <= 16'h0;
      marks_model <= 8'h0;
    end else begin
      outstanding <= outstanding + int'(accept) - int'(dec_vrd_pop);
      first_cycle <= 1'b0;
      lfsr_model <= accept ? leap(lfsr_now) : lfsr_now;
      lfsr_expect_s1 <= lfsr_now[15:0];
      if (kind_s1 == AFD_OPK_FLUSH_MARK) begin
        marks_model <= marks_model ^ (8'h1 << cls_s1);
      end
    end
  end

  // request ages, counted while no init sweep holds the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_waiting <= 1'b0;
      mark_waiting <= 1'b0;
      cmd_age <= 0;
      mark_age <= 0;
      cmd_limit <= AFD_SLOT_WAIT;
    end else begin
      if (cfg_cmd_req && !sch_init_busy) begin
        cmd_waiting <= 1'b1;
        cmd_age <= 0;
        cmd_limit <= AFD_SLOT_WAIT;
      end else if (cmd_waiting) begin
        cmd_age <= cmd_age + 1;
        // a marker written in the last two cycles of the wait goes first
        if (cfg_flush_req && cmd_age >= AFD_SLOT_WAIT - 2) cmd_limit <= AFD_SLOT_WAIT + 1;
      end
      if (is_cmd_s1) cmd_waiting <= 1'b0;
      if (cfg_flush_req && !sch_init_busy) begin
        mark_waiting <= 1'b1;
        mark_age <= 0;
      end else if (mark_waiting) begin
        mark_age <= mark_age + 1;
      end
      if (kind_s1 == AFD_OPK_FLUSH_MARK) mark_waiting <= 1'b0;
    end
  end

  // requests not yet seen at S1, held ones included
  logic cmd_requested;
  logic mark_requested;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_requested  <= 1'b0;
      mark_requested <= 1'b0;
    end else begin
      cmd_requested  <= cfg_cmd_req || (cmd_requested && !is_cmd_s1);
      mark_requested <= cfg_flush_req || (mark_requested && kind_s1 != AFD_OPK_FLUSH_MARK);
    end
  end

  // skip the first edge of the run, because a reset net that starts low in simulation gives the
  // flops no falling edge before it
  logic clocked;
  initial begin
    clocked = 1'b0;
    @(posedge clk);
    clocked = 1'b1;
  end

  // reset and credits, where dec_vrd_pop frees the credit of the transfer in the cycle before
  a_ready_in_reset :
  assert property (@(posedge clk) clocked && !rst_n |-> !desc_ready);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= AFD_CREDITS);

  a_credit_match :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sch_outstanding) == outstanding);

  a_ready_credit :
  assert property (@(posedge clk) disable iff (!rst_n) desc_ready |-> outstanding < AFD_CREDITS);

  a_pop_owed :
  assert property (@(posedge clk) disable iff (!rst_n) dec_vrd_pop |-> outstanding > 0);

  a_ready_init :
  assert property (@(posedge clk) disable iff (!rst_n) sch_init_busy |-> !desc_ready);

  a_ready_after_init_req :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_init_req |=> !desc_ready);

  // one operation per slot
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({accept, take_s0}));

  a_desc_slot :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> kind_s1 == AFD_OPK_DESC);

  a_desc_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) kind_s1 == AFD_OPK_DESC |-> $past(accept));

  a_cmd_once :
  assert property (@(posedge clk) disable iff (!rst_n) is_cmd_s1 |-> cmd_requested);

  a_mark_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_s1 == AFD_OPK_FLUSH_MARK |-> mark_requested);

  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) kind_s1 <= AFD_OPK_SCRUB_SHARED);

  a_len_maint_zero :
  assert property (@(posedge clk) disable iff (!rst_n) kind_s1 != AFD_OPK_DESC |-> len_s1 == 14'd0);

  // stamps of the slot cycle
  a_stamp_common :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_s1 != AFD_OPK_NONE |->
      sch_op_s1[AFD_OP_EPOCH+:EPOCH_W] == $past(
      mtr_epoch
  ) && sch_op_s1[AFD_OP_BANK] == $past(
      cfg_bank
  ) && sch_op_s1[AFD_OP_GEN+:AFD_GEN_W] == $past(
      cfg_gen
  ) && sch_op_s1[AFD_OP_KC+:AFD_KSH_W] == $past(
      mtr_kc
  ) && sch_op_s1[AFD_OP_KP+:AFD_KSH_W] == $past(
      mtr_kp
  ));

  logic [191:0] fs_ar_q;
  logic [ 31:0] dprof_q;
  logic [ 31:0] sprof_q;

  always_ff @(posedge clk) begin
    fs_ar_q <= fs_ar;
    dprof_q <= cfg_dprof;
    sprof_q <= cfg_sprof;
  end

  a_stamp_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_s1 != AFD_OPK_NONE |->
      sch_op_s1[AFD_OP_AR+:AFD_AR_W] == fs_ar_q[int'(cls_s1)*AFD_AR_W+:AFD_AR_W] &&
      sch_op_s1[AFD_OP_DPROF+:AFD_PROF_W] == dprof_q[int'(cls_s1)*AFD_PROF_W+:AFD_PROF_W] &&
      sch_op_s1[AFD_OP_SPROF+:AFD_PROF_W] == sprof_q[int'(cls_s1)*AFD_PROF_W+:AFD_PROF_W]);

  // lfsr
  a_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) sch_lfsr != 31'h0 || first_cycle);

  a_lfsr_state :
  assert property (@(posedge clk) disable iff (!rst_n) !first_cycle |-> sch_lfsr == lfsr_model);

  // the sample is the low half of the state and can be zero
  a_lfsr_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_s1 == AFD_OPK_DESC |-> lfsr_s1 == lfsr_expect_s1);

  // flush marks
  a_marks_stamped :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_s1 != AFD_OPK_NONE |->
      fmark_s1 == ((kind_s1 == AFD_OPK_FLUSH_MARK) ? marks_model ^ (8'h1 << cls_s1) :
                                                    marks_model));

  a_marker_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_s1 == AFD_OPK_FLUSH_MARK |-> cls_s1 == $past(
      cfg_flush_cls
  ));

  a_flush_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_flush_req |=> sch_flush_busy);

  // commands and markers outside init sweeps
  a_cmd_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_waiting && !sch_init_busy |-> cmd_age <= cmd_limit);

  a_mark_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_waiting && !sch_init_busy |-> mark_age <= AFD_SLOT_WAIT);

  // the same bounds hold when an init sweep is requested during the wait
  a_cmd_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_waiting && !is_cmd_s1 |-> cmd_age < cmd_limit);

  a_mark_deadline :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_waiting && kind_s1 != AFD_OPK_FLUSH_MARK |-> mark_age < AFD_SLOT_WAIT);

  // sweeps
  a_init_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sch_init_index) <= LastVisit);

  a_scrub_idx_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sch_scrub_index) <= LastVisit);

  a_set_visit_sig :
  assert property (@(posedge clk) disable iff (!rst_n) is_set_visit_s1 |-> sig_s1[63:12] == 52'h0);

  a_shared_visit_sig :
  assert property (@(posedge clk) disable iff (!rst_n) is_shared_visit_s1 |-> sig_s1 == 64'h0);

  // init start follows the stamp of the first visit of a sweep by one cycle
  a_init_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_init_start == (is_init_s1 && init_visit_s1 == 13'd0));

  a_init_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_init_s1 && int'(init_visit_s1) != LastVisit && !$past(
      cfg_init_req
  ) |=> is_init_s1 && init_visit_s1 == $past(
      init_visit_s1
  ) + 13'd1);

  a_init_busy_visit :
  assert property (@(posedge clk) disable iff (!rst_n) is_init_s1 |-> $past(sch_init_busy));

  a_scrub_visit :
  assert property (@(posedge clk) disable iff (!rst_n)
      kind_s1 == AFD_OPK_SCRUB_SET || kind_s1 == AFD_OPK_SCRUB_SHARED |-> $past(
      sch_scrub_active
  ));

  // scrub period and start, from a period of the checker's own
  logic [3:0] scrub_period;
  logic [EPOCH_W-1:0] scrub_epoch;

  wire [3:0] scrub_rule_shift = sch_scrub_active ? scrub_period : cfg_scrub_shift;
  wire [EPOCH_W-1:0] epoch_next = mtr_epoch + EPOCH_W'(1);
  wire scrub_start_rule = mtr_boundary &&
      (epoch_next & ((EPOCH_W'(1) << scrub_rule_shift) - EPOCH_W'(1))) == '0;
  wire [EPOCH_W-1:0] scrub_age = mtr_epoch - scrub_epoch;
  wire [EPOCH_W-1:0] scrub_quarter = EPOCH_W'((1 << scrub_period) >> 2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_period <= 4'd0;
      scrub_epoch  <= '0;
    end else if (scrub_start_rule) begin
      scrub_period <= scrub_rule_shift;
      scrub_epoch  <= epoch_next;
    end
  end

  a_scrub_start :
  assert property (@(posedge clk) disable iff (!rst_n) sch_scrub_start == scrub_start_rule);

  a_scrub_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_scrub_start |=> sch_scrub_active && sch_scrub_index == 13'd0 && !sch_scrub_late &&
      sch_scrub_epoch == scrub_epoch);

  a_scrub_shift_load :
  assert property (@(posedge clk) disable iff (!rst_n) sch_scrub_start |=> sch_scrub_shift == $past(
      scrub_rule_shift
  ));

  a_scrub_shift_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !sch_scrub_start |=> $stable(
      sch_scrub_shift
  ));

  // the epoch steps by one a window, so lateness rises at an age of exactly a quarter
  a_scrub_late_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sch_scrub_late
  ) |-> $past(
      sch_scrub_active && !sch_scrub_start && scrub_age == scrub_quarter
  ));

  a_scrub_late_due :
  assert property (@(posedge clk) disable iff (!rst_n) sch_scrub_active && $past(
      sch_scrub_active && !sch_scrub_start && scrub_age >= scrub_quarter
  ) |-> sch_scrub_late);

  // a late pass with no init sweep busy since it turned late ends before the next start
  logic scrub_init_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_init_seen <= 1'b0;
    end else begin
      scrub_init_seen <= !sch_scrub_start && (scrub_init_seen || (sch_init_busy && (sch_scrub_late ||
          (sch_scrub_active && scrub_age >= scrub_quarter))));
    end
  end

  a_scrub_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_scrub_late && !scrub_init_seen |-> !sch_scrub_start);

  // sweep progress: a late scrub pass outside init sweeps, and the flush sweep
  int scrub_gap;
  int flush_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_gap <= 0;
      flush_gap <= 0;
    end else begin
      scrub_gap <= (take_s0[0] || !sch_scrub_late || sch_init_busy) ? 0 : scrub_gap + 1;
      flush_gap <= (take_s0[4] || take_s0[1] || !sch_flush_run) ? 0 : flush_gap + 1;
    end
  end

  a_scrub_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_scrub_late && !sch_init_busy && scrub_gap >= 11 |-> take_s0[0]);

  a_flush_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_flush_run && flush_gap >= 33 |-> take_s0[1] || (take_s0[2] && sch_init_index == 13'd0));

  c_init_restart :
  cover property (@(posedge clk) disable iff (!rst_n) sch_init_busy && cfg_init_req);

  c_cmd_forced :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_waiting && cmd_age == AFD_SLOT_WAIT);

  c_full_credits :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == AFD_CREDITS);

endmodule
