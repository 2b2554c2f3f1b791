`include "brc_afd_widths.vh"

module brc_afd_sched #(
    parameter EPOCH_W = 12
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                desc_valid,
    output reg                                 desc_ready,
    input  wire [              `AFD_SIG_W-1:0] desc_sig,
    input  wire [              `AFD_CLS_W-1:0] desc_class,
    input  wire [              `AFD_LEN_W-1:0] desc_len,
    input  wire                                dec_vrd_pop,
    input  wire                                cfg_bank,
    input  wire [              `AFD_GEN_W-1:0] cfg_gen,
    input  wire [`AFD_NUM_CLS*`AFD_PROF_W-1:0] cfg_dprof,
    input  wire [`AFD_NUM_CLS*`AFD_PROF_W-1:0] cfg_sprof,
    input  wire [             `AFD_SEED_W-1:0] cfg_seed,
    input  wire                                cfg_seed_load,
    input  wire                                cfg_init_req,
    input  wire [            `AFD_SHIFT_W-1:0] cfg_scrub_shift,
    input  wire                                cfg_cmd_req,
    input  wire [              `AFD_OPK_W-1:0] cfg_cmd_kind,
    input  wire [              `AFD_SIG_W-1:0] cfg_cmd_sig,
    input  wire [              `AFD_CLS_W-1:0] cfg_cmd_cls,
    input  wire [             `AFD_PROF_W-1:0] cfg_cmd_prof,
    input  wire                                cfg_cmd_pin,
    input  wire [             `AFD_FLOW_W-1:0] cfg_cmd_index,
    input  wire                                cfg_flush_req,
    input  wire [              `AFD_CLS_W-1:0] cfg_flush_cls,
    input  wire [                 EPOCH_W-1:0] mtr_epoch,
    input  wire [              `AFD_KSH_W-1:0] mtr_kc,
    input  wire [              `AFD_KSH_W-1:0] mtr_kp,
    input  wire                                mtr_boundary,
    input  wire [  `AFD_NUM_CLS*`AFD_AR_W-1:0] fs_ar,
    output reg  [               `AFD_OP_W-1:0] sch_op_s1,
    output reg                                 sch_init_start,
    output reg                                 sch_init_busy,
    output reg                                 sch_flush_busy,
    output wire                                sch_scrub_active
);

  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"
  `include "brc_afd_regs.vh"

  localparam SCH_CREDIT_W = 6;
  localparam SCH_AGE_W = 6;
  localparam SCH_IDX_W = 13;
  localparam SCH_DELAY_W = 5;
  localparam SCH_PHASE_W = 2;
  localparam [SCH_CREDIT_W-1:0] SCH_CREDITS = AFD_CREDITS;
  localparam [SCH_CREDIT_W-1:0] SCH_CREDIT_ONE = 1;
  localparam [SCH_AGE_W-1:0] SCH_DEADLINE = AFD_SLOT_WAIT;
  localparam [SCH_AGE_W-1:0] SCH_AGE_ONE = 1;
  localparam [SCH_AGE_W:0] SCH_DEADLINE_WIDE = AFD_SLOT_WAIT;
  localparam [SCH_IDX_W-1:0] SCH_IDX_ONE = 1;
  localparam [SCH_IDX_W-1:0] SCH_LAST_SET = AFD_NUM_SETS - 1;
  localparam [SCH_IDX_W-1:0] SCH_LAST_VISIT = AFD_SWEEP_VISITS - 1;
  localparam [SCH_DELAY_W-1:0] SCH_INIT_WAIT = AFD_INIT_DELAY - 1;
  localparam [SCH_DELAY_W-1:0] SCH_DELAY_ONE = 1;
  localparam [SCH_PHASE_W-1:0] SCH_PHASE_ONE = 1;
  localparam [SCH_PHASE_W-1:0] SCH_PHASE_FORCE = 2'd3;
  localparam [EPOCH_W-1:0] SCH_EPOCH_ONE = 1;
  localparam [AFD_NUM_CLS-1:0] SCH_CLS_ONE = 1;

  // sixteen lfsr steps in one leap
  function [AFD_SEED_W-1:0] sch_lfsr_leap;
    input [AFD_SEED_W-1:0] state;
    integer step;
    begin
      sch_lfsr_leap = state;
      for (step = 0; step < AFD_LFSR_W; step = step + 1) begin
        sch_lfsr_leap = {
          sch_lfsr_leap[29:0],
          sch_lfsr_leap[30] ^ sch_lfsr_leap[27] ^ sch_lfsr_leap[25] ^ sch_lfsr_leap[23] ^
              sch_lfsr_leap[15] ^ sch_lfsr_leap[9] ^ sch_lfsr_leap[8] ^ sch_lfsr_leap[4]
        };
      end
    end
  endfunction

  reg [SCH_CREDIT_W-1:0] sch_outstanding;
  reg [AFD_SEED_W-1:0] sch_lfsr;
  reg sch_first;
  reg [AFD_NUM_CLS-1:0] sch_flush_mark;

  reg sch_mark_wait;
  reg sch_mark_hold;
  reg [SCH_AGE_W-1:0] sch_mark_age;
  reg sch_cmd_wait;
  reg sch_cmd_hold;
  reg [SCH_AGE_W-1:0] sch_cmd_age;

  reg sch_init_run;
  reg [SCH_DELAY_W-1:0] sch_init_delay;
  reg [SCH_IDX_W-1:0] sch_init_index;

  reg sch_flush_run;
  reg [AFD_SET_W-1:0] sch_flush_index;
  reg [AFD_CLS_W-1:0] sch_flush_cls;
  reg [SCH_AGE_W-1:0] sch_flush_age;

  reg sch_scrub_run;
  reg [SCH_IDX_W-1:0] sch_scrub_index;
  reg [EPOCH_W-1:0] sch_scrub_epoch;
  reg [AFD_SHIFT_W-1:0] sch_scrub_shift;
  reg sch_scrub_late;
  reg [SCH_PHASE_W-1:0] sch_scrub_phase;

  // slot choice
  wire sch_accept_s0 = desc_valid & desc_ready;

  wire sch_mark_pending_s0 = sch_mark_wait | cfg_flush_req;
  wire sch_cmd_pending_s0 = sch_cmd_wait | cfg_cmd_req;
  wire sch_mark_ready_s0 = sch_mark_wait ? ~(sch_mark_hold & sch_init_busy) :
      (cfg_flush_req & ~sch_init_busy);
  wire sch_cmd_ready_s0 = sch_cmd_wait ? ~(sch_cmd_hold & sch_init_busy) :
      (cfg_cmd_req & ~sch_init_busy);

  wire sch_maintenance_mark_s0 = sch_mark_ready_s0;
  wire sch_maintenance_cmd_s0 = ~sch_mark_ready_s0 & sch_cmd_ready_s0;
  wire sch_maintenance_free_s0 = ~sch_mark_ready_s0 & ~sch_cmd_ready_s0;
  wire sch_maintenance_init_s0 = sch_maintenance_free_s0 & sch_init_run;

  // the slot a late scrub pass forces goes to the scrub ahead of the flush sweep, because
  // back-to-back flushes would otherwise keep the pass from ending before it is restarted
  wire sch_scrub_first_s0 = sch_scrub_late & (sch_scrub_phase == SCH_PHASE_FORCE);
  wire sch_maintenance_flush_s0 = sch_maintenance_free_s0 & ~sch_init_run & sch_flush_run &
      ~sch_scrub_first_s0;
  wire sch_maintenance_scrub_s0 = sch_maintenance_free_s0 & ~sch_init_run & sch_scrub_run &
      (~sch_flush_run | sch_scrub_first_s0);

  wire sch_take_mark_s0 = ~sch_accept_s0 & sch_maintenance_mark_s0;
  wire sch_take_cmd_s0 = ~sch_accept_s0 & sch_maintenance_cmd_s0;
  wire sch_take_init_s0 = ~sch_accept_s0 & sch_maintenance_init_s0;
  wire sch_take_flush_s0 = ~sch_accept_s0 & sch_maintenance_flush_s0;
  wire sch_take_scrub_s0 = ~sch_accept_s0 & sch_maintenance_scrub_s0;

  wire sch_init_last_s0 = sch_take_init_s0 & (sch_init_index == SCH_LAST_VISIT);
  wire sch_flush_last_s0 = sch_take_flush_s0 & (sch_flush_index == SCH_LAST_SET[AFD_SET_W-1:0]);
  wire sch_scrub_last_s0 = sch_take_scrub_s0 & (sch_scrub_index == SCH_LAST_VISIT);
  wire sch_init_start_s0 = sch_take_init_s0 & (sch_init_index == {SCH_IDX_W{1'b0}});

  assign sch_scrub_active = sch_scrub_run;

  // lfsr state and flush marks as stamped
  wire [AFD_SEED_W-1:0] sch_lfsr_s0 = (cfg_seed_load | sch_first) ? cfg_seed : sch_lfsr;
  wire [AFD_SEED_W-1:0] sch_lfsr_advanced = sch_lfsr_leap(sch_lfsr_s0);
  wire [AFD_NUM_CLS-1:0] sch_flush_mark_s0 = sch_flush_mark ^
      (sch_take_mark_s0 ? (SCH_CLS_ONE << cfg_flush_cls) : {AFD_NUM_CLS{1'b0}});

  // maintenance operation of the slot
  reg [AFD_OPK_W-1:0] sch_maintenance_kind_s0;
  reg [AFD_CLS_W-1:0] sch_maintenance_cls_s0;
  reg [AFD_SIG_W-1:0] sch_maintenance_sig_s0;
  reg [AFD_PROF_W-1:0] sch_maintenance_prof_s0;
  reg sch_maintenance_pin_s0;

  always @(*) begin
    sch_maintenance_kind_s0 = AFD_OPK_NONE;
    sch_maintenance_cls_s0  = {AFD_CLS_W{1'b0}};
    sch_maintenance_sig_s0  = {AFD_SIG_W{1'b0}};
    sch_maintenance_prof_s0 = {AFD_PROF_W{1'b0}};
    sch_maintenance_pin_s0  = 1'b0;
    if (sch_maintenance_mark_s0) begin
      sch_maintenance_kind_s0 = AFD_OPK_FLUSH_MARK;
      sch_maintenance_cls_s0  = cfg_flush_cls;
    end else if (sch_maintenance_cmd_s0) begin
      sch_maintenance_kind_s0 = cfg_cmd_kind;
      sch_maintenance_cls_s0  = cfg_cmd_cls;
      sch_maintenance_prof_s0 = cfg_cmd_prof;
      sch_maintenance_pin_s0  = cfg_cmd_pin;
      if (cfg_cmd_kind == AFD_OPK_READ) begin
        sch_maintenance_sig_s0[AFD_FLOW_W-1:0] = cfg_cmd_index;
      end else begin
        sch_maintenance_sig_s0 = cfg_cmd_sig;
      end
    end else if (sch_maintenance_init_s0) begin
      if (sch_init_index > SCH_LAST_SET) begin
        sch_maintenance_kind_s0 = AFD_OPK_INIT_SHARED;
        sch_maintenance_cls_s0  = sch_init_index[AFD_CLS_W-1:0];
      end else begin
        sch_maintenance_kind_s0 = AFD_OPK_INIT_SET;
        sch_maintenance_sig_s0[AFD_SET_W-1:0] = sch_init_index[AFD_SET_W-1:0];
      end
    end else if (sch_maintenance_flush_s0) begin
      sch_maintenance_kind_s0 = AFD_OPK_FLUSH_SET;
      sch_maintenance_cls_s0 = sch_flush_cls;
      sch_maintenance_sig_s0[AFD_SET_W-1:0] = sch_flush_index;
    end else if (sch_maintenance_scrub_s0) begin
      if (sch_scrub_index > SCH_LAST_SET) begin
        sch_maintenance_kind_s0 = AFD_OPK_SCRUB_SHARED;
        sch_maintenance_cls_s0  = sch_scrub_index[AFD_CLS_W-1:0];
      end else begin
        sch_maintenance_kind_s0 = AFD_OPK_SCRUB_SET;
        sch_maintenance_sig_s0[AFD_SET_W-1:0] = sch_scrub_index[AFD_SET_W-1:0];
      end
    end
  end

  // operation word
  wire [AFD_OPK_W-1:0] sch_op_kind_s0 = sch_accept_s0 ? AFD_OPK_DESC : sch_maintenance_kind_s0;
  wire [AFD_CLS_W-1:0] sch_op_cls_s0 = sch_accept_s0 ? desc_class : sch_maintenance_cls_s0;
  wire [AFD_LEN_W-1:0] sch_op_len_s0 = sch_accept_s0 ? desc_len : {AFD_LEN_W{1'b0}};
  wire [AFD_SIG_W-1:0] sch_op_sig_s0 = sch_accept_s0 ? desc_sig : sch_maintenance_sig_s0;
  wire [AFD_PROF_W-1:0] sch_op_prof_s0 = sch_accept_s0 ? {AFD_PROF_W{1'b0}} :
      sch_maintenance_prof_s0;
  wire sch_op_pin_s0 = ~sch_accept_s0 & sch_maintenance_pin_s0;

  reg [AFD_OP_W-1:0] sch_op_s0;
  integer cls;

  always @(*) begin
    sch_op_s0 = {AFD_OP_W{1'b0}};
    sch_op_s0[AFD_OP_KIND+:AFD_OPK_W] = sch_op_kind_s0;
    sch_op_s0[AFD_OP_CLS+:AFD_CLS_W] = sch_op_cls_s0;
    sch_op_s0[AFD_OP_LEN+:AFD_LEN_W] = sch_op_len_s0;
    sch_op_s0[AFD_OP_SIG+:AFD_SIG_W] = sch_op_sig_s0;
    sch_op_s0[AFD_OP_PROF+:AFD_PROF_W] = sch_op_prof_s0;
    sch_op_s0[AFD_OP_PIN] = sch_op_pin_s0;
    sch_op_s0[AFD_OP_BANK] = cfg_bank;
    sch_op_s0[AFD_OP_GEN+:AFD_GEN_W] = cfg_gen;
    sch_op_s0[AFD_OP_KC+:AFD_KSH_W] = mtr_kc;
    sch_op_s0[AFD_OP_KP+:AFD_KSH_W] = mtr_kp;
    sch_op_s0[AFD_OP_FMARK+:AFD_NUM_CLS] = sch_flush_mark_s0;
    sch_op_s0[AFD_OP_LFSR+:AFD_LFSR_W] = sch_lfsr_s0[AFD_LFSR_W-1:0];
    for (cls = 0; cls < AFD_NUM_CLS; cls = cls + 1) begin
      if (sch_op_cls_s0 == cls[AFD_CLS_W-1:0]) begin
        sch_op_s0[AFD_OP_DPROF+:AFD_PROF_W] = cfg_dprof[cls*AFD_PROF_W+:AFD_PROF_W];
        sch_op_s0[AFD_OP_SPROF+:AFD_PROF_W] = cfg_sprof[cls*AFD_PROF_W+:AFD_PROF_W];
        sch_op_s0[AFD_OP_AR+:AFD_AR_W] = fs_ar[cls*AFD_AR_W+:AFD_AR_W];
      end
    end
    sch_op_s0[AFD_OP_EPOCH+:EPOCH_W] = mtr_epoch;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_op_s1 <= {AFD_OP_W{1'b0}};
    end else begin
      sch_op_s1 <= sch_op_s0;
    end
  end

  // lfsr and flush marks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_lfsr <= AFD_RST_LFSR_SEED;
      sch_first <= 1'b1;
      sch_flush_mark <= {AFD_NUM_CLS{1'b0}};
    end else begin
      sch_lfsr <= sch_accept_s0 ? sch_lfsr_advanced : sch_lfsr_s0;
      sch_first <= 1'b0;
      sch_flush_mark <= sch_flush_mark_s0;
    end
  end

  // init sweep
  wire sch_init_busy_next = cfg_init_req | (sch_init_busy & ~sch_init_last_s0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_init_busy  <= 1'b1;
      sch_init_start <= 1'b0;
      sch_init_run   <= 1'b1;
      sch_init_delay <= {SCH_DELAY_W{1'b0}};
      sch_init_index <= {SCH_IDX_W{1'b0}};
    end else begin
      sch_init_busy  <= sch_init_busy_next;
      sch_init_start <= sch_init_start_s0;
      if (cfg_init_req) begin
        sch_init_run   <= 1'b0;
        sch_init_delay <= SCH_INIT_WAIT;
      end else if (sch_init_delay == SCH_DELAY_ONE) begin
        sch_init_run   <= 1'b1;
        sch_init_delay <= {SCH_DELAY_W{1'b0}};
        sch_init_index <= {SCH_IDX_W{1'b0}};
      end else if (sch_init_delay != {SCH_DELAY_W{1'b0}}) begin
        sch_init_delay <= sch_init_delay - SCH_DELAY_ONE;
      end else if (sch_take_init_s0) begin
        sch_init_run   <= ~sch_init_last_s0;
        sch_init_index <= sch_init_last_s0 ? {SCH_IDX_W{1'b0}} : sch_init_index + SCH_IDX_ONE;
      end
    end
  end

  // waiting flush marker and table command
  wire sch_mark_wait_next = sch_mark_pending_s0 & ~sch_take_mark_s0;
  wire sch_cmd_wait_next = sch_cmd_pending_s0 & ~sch_take_cmd_s0;

  // a request that arrives while an init sweep is requested or running is held until it ends,
  // and a new request with no sweep busy releases what is still held from the last one
  wire sch_hold_clear = cfg_init_req & ~sch_init_busy;
  wire sch_mark_hold_next = (sch_mark_wait ? sch_mark_hold : sch_init_busy) & ~sch_hold_clear;
  wire sch_cmd_hold_next = (sch_cmd_wait ? sch_cmd_hold : sch_init_busy) & ~sch_hold_clear;

  wire [SCH_AGE_W-1:0] sch_mark_age_next = ~sch_mark_wait ? SCH_AGE_ONE :
      (sch_mark_age == SCH_DEADLINE) ? SCH_DEADLINE : sch_mark_age + SCH_AGE_ONE;
  wire [SCH_AGE_W-1:0] sch_cmd_age_next = ~sch_cmd_wait ? SCH_AGE_ONE :
      (sch_cmd_age == SCH_DEADLINE) ? SCH_DEADLINE : sch_cmd_age + SCH_AGE_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mark_wait <= 1'b0;
      sch_mark_hold <= 1'b0;
      sch_mark_age  <= {SCH_AGE_W{1'b0}};
      sch_cmd_wait  <= 1'b0;
      sch_cmd_hold  <= 1'b0;
      sch_cmd_age   <= {SCH_AGE_W{1'b0}};
    end else begin
      sch_mark_wait <= sch_mark_wait_next;
      sch_mark_hold <= sch_mark_wait_next & sch_mark_hold_next;
      sch_mark_age  <= sch_mark_wait_next ? sch_mark_age_next : {SCH_AGE_W{1'b0}};
      sch_cmd_wait  <= sch_cmd_wait_next;
      sch_cmd_hold  <= sch_cmd_wait_next & sch_cmd_hold_next;
      sch_cmd_age   <= sch_cmd_wait_next ? sch_cmd_age_next : {SCH_AGE_W{1'b0}};
    end
  end

  // flush sweep, dropped when an init sweep starts because that clears every set anyway
  wire sch_flush_run_next = sch_take_mark_s0 |
      (sch_flush_run & ~sch_init_start_s0 & ~sch_flush_last_s0);
  wire [SCH_AGE_W-1:0] sch_flush_age_next = (sch_take_mark_s0 | sch_take_flush_s0) ? SCH_AGE_ONE :
      (sch_flush_age == SCH_DEADLINE) ? SCH_DEADLINE : sch_flush_age + SCH_AGE_ONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_flush_run   <= 1'b0;
      sch_flush_busy  <= 1'b0;
      sch_flush_index <= {AFD_SET_W{1'b0}};
      sch_flush_cls   <= {AFD_CLS_W{1'b0}};
      sch_flush_age   <= {SCH_AGE_W{1'b0}};
    end else begin
      sch_flush_run  <= sch_flush_run_next;
      sch_flush_busy <= sch_mark_wait_next | sch_flush_run_next;
      sch_flush_age  <= sch_flush_run_next ? sch_flush_age_next : {SCH_AGE_W{1'b0}};
      if (sch_take_mark_s0) begin
        sch_flush_index <= {AFD_SET_W{1'b0}};
        sch_flush_cls   <= cfg_flush_cls;
      end else if (sch_take_flush_s0) begin
        sch_flush_index <= sch_flush_index + SCH_IDX_ONE[AFD_SET_W-1:0];
      end
    end
  end

  // scrub pass, whose period is taken from SCRUB_CFG only at a start with no pass running, so
  // that no sequence of writes can restart a pass before it turns late and ends
  wire [AFD_SHIFT_W-1:0] sch_scrub_period = sch_scrub_run ? sch_scrub_shift : cfg_scrub_shift;
  wire [EPOCH_W-1:0] sch_epoch_next = mtr_epoch + SCH_EPOCH_ONE;
  wire [EPOCH_W-1:0] sch_scrub_mask = ~({EPOCH_W{1'b1}} << sch_scrub_period);
  wire [EPOCH_W-1:0] sch_scrub_quarter = (SCH_EPOCH_ONE << sch_scrub_shift) >> 2;
  wire [EPOCH_W-1:0] sch_scrub_age = mtr_epoch - sch_scrub_epoch;
  wire sch_scrub_start = mtr_boundary & ((sch_epoch_next & sch_scrub_mask) == {EPOCH_W{1'b0}});
  wire sch_scrub_run_next = sch_scrub_start | (sch_scrub_run & ~sch_scrub_last_s0);
  wire sch_scrub_late_next = ~sch_scrub_start & sch_scrub_run_next &
      (sch_scrub_late | (sch_scrub_age >= sch_scrub_quarter));
  wire [SCH_PHASE_W-1:0] sch_scrub_phase_next = sch_scrub_late ? sch_scrub_phase + SCH_PHASE_ONE :
      {SCH_PHASE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_scrub_run   <= 1'b0;
      sch_scrub_index <= {SCH_IDX_W{1'b0}};
      sch_scrub_epoch <= {EPOCH_W{1'b0}};
      sch_scrub_shift <= AFD_RST_SCRUB_SHIFT;
      sch_scrub_late  <= 1'b0;
      sch_scrub_phase <= {SCH_PHASE_W{1'b0}};
    end else begin
      sch_scrub_run   <= sch_scrub_run_next;
      sch_scrub_late  <= sch_scrub_late_next;
      sch_scrub_phase <= sch_scrub_late_next ? sch_scrub_phase_next : {SCH_PHASE_W{1'b0}};
      if (sch_scrub_start) begin
        sch_scrub_index <= {SCH_IDX_W{1'b0}};
        sch_scrub_epoch <= sch_epoch_next;
        sch_scrub_shift <= sch_scrub_period;
      end else if (sch_take_scrub_s0) begin
        sch_scrub_index <= sch_scrub_last_s0 ? {SCH_IDX_W{1'b0}} : sch_scrub_index + SCH_IDX_ONE;
      end
    end
  end

  // forced slots, each request counted behind those that go first so that all meet the bound
  wire sch_mark_due = sch_mark_wait_next &
      (sch_mark_hold_next | (sch_mark_age_next >= SCH_DEADLINE));
  wire sch_cmd_due = sch_cmd_wait_next &
      (sch_cmd_hold_next | (sch_cmd_age_next >= SCH_DEADLINE) |
       (sch_mark_wait_next & (sch_cmd_age_next >= SCH_DEADLINE - SCH_AGE_ONE)));
  wire [SCH_AGE_W:0] sch_flush_slack = {1'b0, sch_flush_age_next} +
      {{SCH_AGE_W{1'b0}}, sch_mark_wait_next} + {{SCH_AGE_W{1'b0}}, sch_cmd_wait_next};
  wire sch_flush_due = sch_flush_run_next & (sch_flush_slack >= SCH_DEADLINE_WIDE);
  wire sch_scrub_due = sch_scrub_late_next & (sch_scrub_phase_next == SCH_PHASE_FORCE);
  wire sch_force_next = sch_mark_due | sch_cmd_due | sch_flush_due | sch_scrub_due;

  // credits and desc_ready, where dec_vrd_pop returns the credit of the transfer in the cycle before
  wire [SCH_CREDIT_W-1:0] sch_outstanding_next = sch_outstanding +
      (sch_accept_s0 ? SCH_CREDIT_ONE : {SCH_CREDIT_W{1'b0}}) -
      (dec_vrd_pop ? SCH_CREDIT_ONE : {SCH_CREDIT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_outstanding <= {SCH_CREDIT_W{1'b0}};
      desc_ready      <= 1'b0;
    end else begin
      sch_outstanding <= sch_outstanding_next;
      desc_ready <= ~sch_init_busy_next & ~sch_force_next & (sch_outstanding_next < SCH_CREDITS);
    end
  end

endmodule
