module brc_afd_sched_formal #(
    parameter int EPOCH_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic desc_valid,
    input logic [63:0] desc_sig,
    input logic [2:0] desc_class,
    input logic [13:0] desc_len,
    input logic vrd_transfer,
    input logic cfg_bank,
    input logic [7:0] cfg_gen,
    input logic [31:0] cfg_dprof,
    input logic [31:0] cfg_sprof,
    input logic [30:0] cfg_seed,
    input logic cfg_seed_load,
    input logic cfg_init_req,
    input logic [3:0] cfg_scrub_shift,
    input logic cfg_cmd_req,
    input logic [3:0] cfg_cmd_kind,
    input logic [63:0] cfg_cmd_sig,
    input logic [2:0] cfg_cmd_cls,
    input logic [3:0] cfg_cmd_prof,
    input logic cfg_cmd_pin,
    input logic [13:0] cfg_cmd_index,
    input logic cfg_flush_req,
    input logic [2:0] cfg_flush_cls,
    input logic [EPOCH_W-1:0] mtr_epoch,
    input logic [2:0] mtr_kc,
    input logic [2:0] mtr_kp,
    input logic mtr_boundary,
    input logic [191:0] fs_ar
);

  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"
  `include "brc_afd_regs.vh"

  localparam int OWED_W = 7;
  localparam int SCH_INDEX_W = 13;
  localparam int WAIT_W = 7;
  localparam int GAP_W = 6;
  localparam int CMD_SPACE = 9;
  localparam int SCRUB_GAP = 12;
  localparam int FLUSH_GAP = 34;
  localparam int WINDOW_W = AFD_K_MIN;
  localparam int LATE_W = 22;

  logic desc_ready;
  logic dec_vrd_pop;
  logic [AFD_OP_W-1:0] sch_op_s1;
  logic sch_init_start;
  logic sch_init_busy;
  logic sch_flush_busy;
  logic sch_scrub_active;

  brc_afd_sched #(
      .EPOCH_W(EPOCH_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_valid      (desc_valid),
      .desc_ready      (desc_ready),
      .desc_sig        (desc_sig),
      .desc_class      (desc_class),
      .desc_len        (desc_len),
      .dec_vrd_pop     (dec_vrd_pop),
      .cfg_bank        (cfg_bank),
      .cfg_gen         (cfg_gen),
      .cfg_dprof       (cfg_dprof),
      .cfg_sprof       (cfg_sprof),
      .cfg_seed        (cfg_seed),
      .cfg_seed_load   (cfg_seed_load),
      .cfg_init_req    (cfg_init_req),
      .cfg_scrub_shift (cfg_scrub_shift),
      .cfg_cmd_req     (cfg_cmd_req),
      .cfg_cmd_kind    (cfg_cmd_kind),
      .cfg_cmd_sig     (cfg_cmd_sig),
      .cfg_cmd_cls     (cfg_cmd_cls),
      .cfg_cmd_prof    (cfg_cmd_prof),
      .cfg_cmd_pin     (cfg_cmd_pin),
      .cfg_cmd_index   (cfg_cmd_index),
      .cfg_flush_req   (cfg_flush_req),
      .cfg_flush_cls   (cfg_flush_cls),
      .mtr_epoch       (mtr_epoch),
      .mtr_kc          (mtr_kc),
      .mtr_kp          (mtr_kp),
      .mtr_boundary    (mtr_boundary),
      .fs_ar           (fs_ar),
      .sch_op_s1       (sch_op_s1),
      .sch_init_start  (sch_init_start),
      .sch_init_busy   (sch_init_busy),
      .sch_flush_busy  (sch_flush_busy),
      .sch_scrub_active(sch_scrub_active)
  );

  wire accept = desc_valid & desc_ready;
  wire [3:0] kind_s1 = sch_op_s1[AFD_OP_KIND+:AFD_OPK_W];
  wire cmd_s1 = (kind_s1 >= AFD_OPK_INSTALL) && (kind_s1 <= AFD_OPK_READ);
  wire mark_s1 = kind_s1 == AFD_OPK_FLUSH_MARK;
  wire init_first_s1 = (kind_s1 == AFD_OPK_INIT_SET) &&
      (sch_op_s1[AFD_OP_SIG+:AFD_SET_W] == {AFD_SET_W{1'b0}});
  wire [5:0] take_s0 = {
    accept,
    u_sched.sch_take_mark_s0,
    u_sched.sch_take_cmd_s0,
    u_sched.sch_take_init_s0,
    u_sched.sch_take_flush_s0,
    u_sched.sch_take_scrub_s0
  };

  // reset in the first cycle, free afterwards
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // environment: one APB write completes per cycle at most, a command or
  // flush is not requested while the previous one is busy, a verdict is
  // transferred only when one is owed, and command kinds and the scrub period
  // are legal
  logic [OWED_W-1:0] owed;
  logic cmd_busy;
  logic [3:0] cmd_since;

  always_comb begin
    if (!started) assume (!rst_n);
    assume ($countones({cfg_init_req, cfg_cmd_req, cfg_flush_req, cfg_seed_load}) <= 1);
    assume (!cfg_cmd_req || !cmd_busy);
    assume (!cfg_flush_req || !sch_flush_busy);
    assume (!vrd_transfer || owed != '0);
    assume (cfg_cmd_kind >= AFD_OPK_INSTALL && cfg_cmd_kind <= AFD_OPK_READ);
    assume (cfg_scrub_shift >= 4'(AFD_SCRUB_MIN) && cfg_scrub_shift <= 4'(AFD_SCRUB_MAX));
  end

  // verdicts owed and requests outstanding
  logic accepted;
  logic mark_busy;
  logic ready_free;

  // the result of a command started in s is written at s+8, so the next
  // request comes no earlier than s+10, nine cycles after S1; only the sweep
  // bounds need this, and the other tasks drop it to stay fast
  always_comb begin
    m_cmd_space : assume (!cfg_cmd_req || cmd_since >= 4'(CMD_SPACE));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed        <= '0;
      dec_vrd_pop <= 1'b0;
      ready_free  <= 1'b0;
      accepted    <= 1'b0;
      cmd_busy    <= 1'b0;
      cmd_since   <= '1;
      mark_busy   <= 1'b0;
    end else begin
      owed        <= owed + OWED_W'(accept) - OWED_W'(vrd_transfer);
      dec_vrd_pop <= vrd_transfer;
      ready_free  <= ~u_sched.sch_init_busy_next & ~u_sched.sch_force_next;
      accepted    <= accept;
      cmd_busy    <= cfg_cmd_req | (cmd_busy & ~cmd_s1);
      cmd_since   <= cmd_s1 ? 4'd1 : (cmd_since == '1) ? cmd_since : cmd_since + 1'b1;
      mark_busy   <= cfg_flush_req | (mark_busy & ~mark_s1);
    end
  end

  // wait of a command or marker requested with no init sweep busy, in
  // cycles since the request; a marker requested in the last two cycles of
  // a command's wait can take its forced slot and push it one cycle later
  logic cmd_track;
  logic [WAIT_W-1:0] cmd_wait;
  logic cmd_late;
  logic mark_track;
  logic [WAIT_W-1:0] mark_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_track  <= 1'b0;
      cmd_wait   <= '0;
      cmd_late   <= 1'b0;
      mark_track <= 1'b0;
      mark_wait  <= '0;
    end else begin
      if (cfg_cmd_req) begin
        cmd_track <= ~sch_init_busy;
        cmd_wait  <= WAIT_W'(1);
        cmd_late  <= 1'b0;
      end else if (cmd_track) begin
        cmd_track <= ~cmd_s1;
        cmd_wait  <= (cmd_wait == '1) ? cmd_wait : cmd_wait + 1'b1;
        cmd_late  <= cmd_late | (cfg_flush_req & (cmd_wait >= WAIT_W'(AFD_SLOT_WAIT - 1)));
      end
      if (cfg_flush_req) begin
        mark_track <= ~sch_init_busy;
        mark_wait  <= WAIT_W'(1);
      end else if (mark_track) begin
        mark_track <= ~mark_s1;
        mark_wait  <= (mark_wait == '1) ? mark_wait : mark_wait + 1'b1;
      end
    end
  end

  // cycles since the last scrub visit, the pass turning late or the end of an
  // init sweep, and since the last flush marker or visit
  logic [GAP_W-1:0] scrub_gap;
  logic [GAP_W-1:0] flush_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_gap <= '0;
      flush_gap <= '0;
    end else begin
      if (u_sched.sch_take_scrub_s0 || !u_sched.sch_scrub_late || sch_init_busy) scrub_gap <= '0;
      else if (scrub_gap != '1) scrub_gap <= scrub_gap + 1'b1;
      if (u_sched.sch_take_mark_s0 || u_sched.sch_take_flush_s0 || !u_sched.sch_flush_run)
        flush_gap <= '0;
      else if (flush_gap != '1) flush_gap <= flush_gap + 1'b1;
    end
  end

  // scrub period and start, from a period of the harness's own; the epoch is free, so the age
  // of a pass can jump past a quarter of its period
  logic [3:0] scrub_period;
  logic [EPOCH_W-1:0] scrub_epoch;
  logic scrub_start_q;
  logic [3:0] rule_shift_q;
  logic [3:0] scrub_shift_q;
  logic scrub_late_q;
  logic scrub_due_q;

  wire [3:0] scrub_rule_shift = sch_scrub_active ? scrub_period : cfg_scrub_shift;
  wire [EPOCH_W-1:0] epoch_next = mtr_epoch + EPOCH_W'(1);
  wire scrub_start_rule = mtr_boundary &&
      (epoch_next & ((EPOCH_W'(1) << scrub_rule_shift) - EPOCH_W'(1))) == '0;
  wire [EPOCH_W-1:0] scrub_age = mtr_epoch - scrub_epoch;
  wire [EPOCH_W-1:0] scrub_quarter = EPOCH_W'((1 << scrub_period) >> 2);
  wire scrub_due = sch_scrub_active && !scrub_start_rule && scrub_age >= scrub_quarter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_period  <= 4'd0;
      scrub_epoch   <= '0;
      scrub_start_q <= 1'b0;
      rule_shift_q  <= 4'd0;
      scrub_shift_q <= AFD_RST_SCRUB_SHIFT;
      scrub_late_q  <= 1'b0;
      scrub_due_q   <= 1'b0;
    end else begin
      if (scrub_start_rule) begin
        scrub_period <= scrub_rule_shift;
        scrub_epoch  <= epoch_next;
      end
      scrub_start_q <= scrub_start_rule;
      rule_shift_q  <= scrub_rule_shift;
      scrub_shift_q <= u_sched.sch_scrub_shift;
      scrub_late_q  <= u_sched.sch_scrub_late;
      scrub_due_q   <= scrub_due;
    end
  end

  // epoch and window as the meter drives them, assumed in the ends task only: the epoch steps by
  // one after each boundary, and a window lasts at least 2^14 cycles
  logic [ EPOCH_W-1:0] epoch_count;
  logic [WINDOW_W-1:0] window_count;

  always_comb begin
    m_epoch_step : assume (mtr_epoch == epoch_count);
    m_window_min : assume (!mtr_boundary || window_count == '1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_count  <= '0;
      window_count <= '0;
    end else begin
      epoch_count <= epoch_count + EPOCH_W'(mtr_boundary);
      window_count <= mtr_boundary ? '0 : (window_count == '1) ? window_count : window_count + 1'b1;
    end
  end

  // a late pass with no init sweep busy since it turned late: cycles, visits and boundaries since
  // the cycle in which it turned late
  logic scrub_init_seen;
  logic [LATE_W-1:0] late_cycles;
  logic [LATE_W-1:0] late_visits;
  logic [EPOCH_W-1:0] late_windows;

  wire scrub_clean = u_sched.sch_scrub_late && !scrub_init_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_init_seen <= 1'b0;
      late_cycles     <= '0;
      late_visits     <= '0;
      late_windows    <= '0;
    end else begin
      scrub_init_seen <= !scrub_start_rule &&
          (scrub_init_seen || (sch_init_busy && (scrub_due || u_sched.sch_scrub_late)));
      if (!u_sched.sch_scrub_late || sch_init_busy) begin
        late_cycles  <= '0;
        late_visits  <= '0;
        late_windows <= '0;
      end else begin
        late_cycles  <= late_cycles + 1'b1;
        late_visits  <= late_visits + LATE_W'(u_sched.sch_take_scrub_s0);
        late_windows <= late_windows + EPOCH_W'(mtr_boundary);
      end
    end
  end

  // credits, a transfer counted from the cycle after it, when dec_vrd_pop is high
  a_owed_bound :
  assert property (@(posedge clk) !rst_n || owed <= OWED_W'(AFD_CREDITS));

  a_ready_credit :
  assert property (@(posedge clk) !rst_n || !desc_ready ||
                   owed + OWED_W'(dec_vrd_pop) < OWED_W'(AFD_CREDITS));

  a_credit_free :
  assert property (@(posedge clk) !rst_n || !ready_free || desc_ready ||
                   owed + OWED_W'(dec_vrd_pop) >= OWED_W'(AFD_CREDITS));

  a_ready_in_init :
  assert property (@(posedge clk) !rst_n || !sch_init_busy || !desc_ready);

  // one operation per slot, a descriptor exactly when one is accepted
  a_one_take :
  assert property (@(posedge clk) !rst_n || $countones(take_s0) <= 1);

  a_desc_slot :
  assert property (@(posedge clk) !rst_n || (kind_s1 == AFD_OPK_DESC) == accepted);

  a_cmd_once :
  assert property (@(posedge clk) !rst_n || !cmd_s1 || cmd_busy);

  a_mark_once :
  assert property (@(posedge clk) !rst_n || !mark_s1 || mark_busy);

  // init start in the cycle after the first visit of a sweep is stamped
  a_init_start :
  assert property (@(posedge clk) !rst_n || sch_init_start == init_first_s1);

  // started by w+32, or w+33 behind a late marker; the op started in cycle
  // s is seen at S1 in s+1, where the wait counter reads s+1-w
  a_cmd_bound :
  assert property (@(posedge clk) !rst_n || !cmd_track || cmd_s1 ||
                   cmd_wait <= WAIT_W'(AFD_SLOT_WAIT) + WAIT_W'(cmd_late));

  a_mark_bound :
  assert property (@(posedge clk) !rst_n || !mark_track || mark_s1 ||
                   mark_wait <= WAIT_W'(AFD_SLOT_WAIT));

  // scrub start at a multiple of the running pass's own period, or of SCRUB_CFG when none runs
  a_scrub_start :
  assert property (@(posedge clk) !rst_n || u_sched.sch_scrub_start == scrub_start_rule);

  a_scrub_restart :
  assert property (@(posedge clk) !rst_n || !scrub_start_q ||
                   (sch_scrub_active && u_sched.sch_scrub_index == '0 && !u_sched.sch_scrub_late &&
                    u_sched.sch_scrub_epoch == scrub_epoch));

  a_scrub_shift_load :
  assert property (@(posedge clk) !rst_n || !scrub_start_q || u_sched.sch_scrub_shift == rule_shift_q);

  a_scrub_shift_hold :
  assert property (@(posedge clk) !rst_n || scrub_start_q ||
                   u_sched.sch_scrub_shift == scrub_shift_q);

  // late from the cycle after the age of a running pass reaches a quarter of its period
  a_scrub_late_rise :
  assert property (@(posedge clk) !rst_n || !u_sched.sch_scrub_late || scrub_late_q || scrub_due_q);

  a_scrub_late_due :
  assert property (@(posedge clk) !rst_n || !sch_scrub_active || !scrub_due_q ||
                   u_sched.sch_scrub_late);

  // a late pass with no init sweep busy ends before the next start
  a_scrub_ends :
  assert property (@(posedge clk) !rst_n || !scrub_clean || !u_sched.sch_scrub_start);

  // lemmas of the ends task on the registers of brc_afd_sched, which hold for this RTL only
  a_scrub_model :
  assert property (@(posedge clk) !rst_n || !sch_scrub_active ||
                   (u_sched.sch_scrub_shift == scrub_period && u_sched.sch_scrub_epoch == scrub_epoch &&
                    scrub_period >= 4'(AFD_SCRUB_MIN) && scrub_period <= 4'(AFD_SCRUB_MAX) &&
                    scrub_epoch[AFD_SCRUB_MIN-1:0] == '0));

  a_scrub_index_range :
  assert property (@(posedge clk) !rst_n ||
                   u_sched.sch_scrub_index <= SCH_INDEX_W'(AFD_SWEEP_VISITS - 1));

  a_scrub_turn :
  assert property (@(posedge clk) !rst_n || !sch_scrub_active || u_sched.sch_scrub_late ||
                   scrub_age < scrub_quarter ||
                   (scrub_age == scrub_quarter && window_count == '0));

  a_late_age :
  assert property (@(posedge clk) !rst_n || !scrub_clean ||
                   (scrub_age == scrub_quarter + late_windows && scrub_gap < GAP_W'(SCRUB_GAP)));

  a_late_visits :
  assert property (@(posedge clk) !rst_n || !scrub_clean ||
                   (late_cycles <= late_visits * LATE_W'(SCRUB_GAP) + LATE_W'(scrub_gap) &&
                    late_visits <= LATE_W'(u_sched.sch_scrub_index)));

  a_late_windows :
  assert property (@(posedge clk) !rst_n || !scrub_clean ||
                   late_cycles + LATE_W'(1) >=
                   (LATE_W'(late_windows) << WINDOW_W) + LATE_W'(window_count));

  // a late pass visits within 12 cycles outside init sweeps, and a flush
  // visit follows the marker or the previous visit within 34 cycles
  a_scrub_bound :
  assert property (@(posedge clk) !rst_n || !u_sched.sch_scrub_late || sch_init_busy ||
                   u_sched.sch_take_scrub_s0 || scrub_gap < GAP_W'(SCRUB_GAP - 1));

  a_flush_bound :
  assert property (@(posedge clk) !rst_n || !u_sched.sch_flush_run || u_sched.sch_init_start_s0 ||
                   u_sched.sch_take_flush_s0 || flush_gap < GAP_W'(FLUSH_GAP - 1));

endmodule
