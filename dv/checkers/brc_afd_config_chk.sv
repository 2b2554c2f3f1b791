module brc_afd_config_chk #(
    parameter EPOCH_W = 12
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    mtr_boundary_next,
    lk_s8_prof_bank,
    lk_s8_prof,
    lk_cres_valid,
    cfg_bank,
    cfg_gen,
    cfg_commit,
    cfg_wshift_new,
    cfg_active_out,
    cfg_limits_next,
    cfg_s9_weight,
    cfg_s9_floor,
    cfg_seed,
    cfg_seed_load,
    cfg_init_req,
    cfg_cmd_req,
    cfg_cmd_kind,
    cfg_flush_req,
    cfg_snap_req,
    cfg_commit_wait,
    cfg_commit_pending,
    cfg_refill,
    cfg_cmd_busy,
    cfg_cmd_done,
    cfg_flush_busy,
    cfg_bank0_wshift,
    cfg_bank1_wshift,
    cfg_bank0_active,
    cfg_bank1_active,
    cfg_bank0_limits,
    cfg_bank1_limits,
    cfg_bank0_weight,
    cfg_bank1_weight,
    cfg_bank0_floor,
    cfg_bank1_floor,
    cfg_bank0_state,
    cfg_bank1_state
);

  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"
  `include "brc_afd_regs.vh"

  localparam int CHK_BANK_W = AFD_KSH_W + AFD_TUPD_W +
      AFD_NUM_CLS * (2 * AFD_QD_W + 2 * AFD_AR_W + 3 * AFD_SHIFT_W + 2 * AFD_PROF_W) +
      AFD_NUM_PROF * (AFD_WEIGHT_W + AFD_FLOOR_W);
  localparam int CHK_ACTIVE_W = AFD_TUPD_W + AFD_NUM_CLS * (2 * AFD_QD_W + 3 * AFD_SHIFT_W + 2 * AFD_PROF_W);
  localparam int CHK_LIMITS_W = 2 * AFD_NUM_CLS * AFD_AR_W;
  localparam int CHK_DRAIN = AFD_LATENCY;
  localparam logic [11:0] CHK_CLS_END = AFD_REG_CLS_BASE + AFD_REG_CLS_STRIDE * 12'(unsigned'(AFD_NUM_CLS));
  localparam logic [11:0] CHK_PROF_END = AFD_REG_PROF_BASE + AFD_REG_PROF_STRIDE * 12'(unsigned'(AFD_NUM_PROF));

  input logic clk;
  input logic rst_n;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [11:0] apb_paddr;
  input logic [31:0] apb_pwdata;
  input logic [3:0] apb_pstrb;
  input logic [31:0] apb_prdata;
  input logic apb_pready;
  input logic apb_pslverr;

  input logic mtr_boundary_next;
  input logic lk_s8_prof_bank;
  input logic [AFD_PROF_W-1:0] lk_s8_prof;
  input logic lk_cres_valid;

  input logic cfg_bank;
  input logic [7:0] cfg_gen;
  input logic cfg_commit;
  input logic [AFD_KSH_W-1:0] cfg_wshift_new;
  input logic [CHK_ACTIVE_W-1:0] cfg_active_out;
  input logic [CHK_LIMITS_W-1:0] cfg_limits_next;
  input logic [AFD_WEIGHT_W-1:0] cfg_s9_weight;
  input logic [AFD_FLOOR_W-1:0] cfg_s9_floor;
  input logic [AFD_SEED_W-1:0] cfg_seed;
  input logic cfg_seed_load;
  input logic cfg_init_req;
  input logic cfg_cmd_req;
  input logic [3:0] cfg_cmd_kind;
  input logic cfg_flush_req;
  input logic cfg_snap_req;

  // internal state of the unit
  input logic cfg_commit_wait;
  input logic cfg_commit_pending;
  input logic cfg_refill;
  input logic cfg_cmd_busy;
  input logic cfg_cmd_done;
  input logic cfg_flush_busy;
  input logic [AFD_KSH_W-1:0] cfg_bank0_wshift;
  input logic [AFD_KSH_W-1:0] cfg_bank1_wshift;
  input logic [CHK_ACTIVE_W-1:0] cfg_bank0_active;
  input logic [CHK_ACTIVE_W-1:0] cfg_bank1_active;
  input logic [CHK_LIMITS_W-1:0] cfg_bank0_limits;
  input logic [CHK_LIMITS_W-1:0] cfg_bank1_limits;
  input logic [AFD_NUM_PROF*AFD_WEIGHT_W-1:0] cfg_bank0_weight;
  input logic [AFD_NUM_PROF*AFD_WEIGHT_W-1:0] cfg_bank1_weight;
  input logic [AFD_NUM_PROF*AFD_FLOOR_W-1:0] cfg_bank0_floor;
  input logic [AFD_NUM_PROF*AFD_FLOOR_W-1:0] cfg_bank1_floor;
  input logic [CHK_BANK_W-1:0] cfg_bank0_state;
  input logic [CHK_BANK_W-1:0] cfg_bank1_state;

  logic                    access;
  logic                    write_access;
  logic [            11:0] addr;
  logic                    shadow_addr;
  logic                    full_strobe;
  logic [   CHK_DRAIN-1:0] commit_history;
  logic                    in_reset;
  logic [             3:0] stamped_age;
  logic                    access_q;
  logic [            48:0] request;
  logic [            48:0] request_q;
  logic                    hold_q;
  logic [2*CHK_BANK_W-1:0] banks_q;
  logic                    busy_q;
  logic                    commit_q;
  logic                    refill_q;
  logic                    result_q;
  logic                    commit_write_q;
  logic [             7:0] gen_q;
  logic                    bank_q;
  logic [  CHK_BANK_W-1:0] active_q;
  logic [  CHK_BANK_W-1:0] active_state;
  logic                    commit_write;
  logic                    commit_due_q;
  logic                    boundary_q;
  logic [CHK_LIMITS_W-1:0] limits_next_q;
  logic [AFD_WEIGHT_W-1:0] weight_s8;
  logic [ AFD_FLOOR_W-1:0] floor_s8;
  logic [AFD_WEIGHT_W-1:0] weight_s9;
  logic [ AFD_FLOOR_W-1:0] floor_s9;
  logic [  AFD_SEED_W-1:0] seed_q;
  logic                    seed_write;

  assign access = apb_psel && apb_penable && !apb_pready;
  assign write_access = access && apb_pwrite;
  assign addr = {apb_paddr[11:2], 2'b00};
  assign full_strobe = apb_pstrb == 4'b1111;
  assign shadow_addr = (addr == AFD_REG_WIN_CFG) || (addr == AFD_REG_TUPD_CFG) ||
      ((addr >= AFD_REG_CLS_BASE) && (addr < CHK_CLS_END)) ||
      ((addr >= AFD_REG_PROF_BASE) && (addr < CHK_PROF_END));
  assign active_state = cfg_bank ? cfg_bank1_state : cfg_bank0_state;
  // a read leaves write data and strobes undefined
  assign request = {apb_paddr, apb_pwrite, apb_pwrite ? {apb_pwdata, apb_pstrb} : 36'd0};
  assign commit_write = write_access && full_strobe && addr == AFD_REG_COMMIT && apb_pwdata[0] &&
      !cfg_commit_pending;

  // weight and floor of the profile at S8, from the bank it was stamped with
  assign weight_s8 = lk_s8_prof_bank ?
      cfg_bank1_weight[int'(lk_s8_prof)*AFD_WEIGHT_W+:AFD_WEIGHT_W] :
      cfg_bank0_weight[int'(lk_s8_prof)*AFD_WEIGHT_W+:AFD_WEIGHT_W];
  assign floor_s8 = lk_s8_prof_bank ?
      cfg_bank1_floor[int'(lk_s8_prof)*AFD_FLOOR_W+:AFD_FLOOR_W] :
      cfg_bank0_floor[int'(lk_s8_prof)*AFD_FLOOR_W+:AFD_FLOOR_W];
  assign seed_write = write_access && full_strobe && addr == AFD_REG_LFSR_SEED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_reset <= 1'b1;
    else in_reset <= 1'b0;
  end

  // the S8 stamp is only defined once an op stamped after reset has reached S8
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stamped_age <= 4'd0;
    else if (stamped_age != 4'd9) stamped_age <= stamped_age + 4'd1;
  end

  // previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= 1'b0;
      request_q <= '0;
      hold_q <= 1'b0;
      banks_q <= '0;
      busy_q <= 1'b0;
      commit_q <= 1'b0;
      refill_q <= 1'b0;
      result_q <= 1'b0;
      commit_write_q <= 1'b0;
      gen_q <= '0;
      bank_q <= 1'b0;
      active_q <= '0;
      commit_due_q <= 1'b0;
      boundary_q <= 1'b0;
      limits_next_q <= '0;
      weight_s9 <= '0;
      floor_s9 <= '0;
      seed_q <= AFD_RST_LFSR_SEED;
    end else begin
      access_q <= access;
      request_q <= request;
      hold_q <= cfg_commit_pending && !cfg_refill;
      banks_q <= {cfg_bank0_state, cfg_bank1_state};
      busy_q <= cfg_cmd_busy;
      commit_q <= cfg_commit;
      refill_q <= cfg_refill;
      result_q <= lk_cres_valid;
      commit_write_q <= write_access && addr == AFD_REG_COMMIT;
      gen_q <= cfg_gen;
      bank_q <= cfg_bank;
      active_q <= active_state;
      commit_due_q <= mtr_boundary_next && (cfg_commit_wait || commit_write);
      boundary_q <= mtr_boundary_next;
      limits_next_q <= cfg_limits_next;
      weight_s9 <= weight_s8;
      floor_s9 <= floor_s8;
      seed_q <= cfg_seed;
    end
  end

  // commits of the last cycles, youngest in bit 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_history <= '0;
    else commit_history <= {commit_history[CHK_DRAIN-2:0], cfg_commit};
  end

  // apb completer
  // in_reset also covers the first cycle out of reset; using it instead of rst_n keeps rst_n a
  // purely asynchronous net for lint
  a_no_response_in_reset :
  assert property (@(posedge clk) in_reset |-> !apb_pready && !apb_pslverr && apb_prdata == '0);

  a_pready_ends_access :
  assert property (@(posedge clk) disable iff (in_reset) apb_pready |-> access_q);

  a_pready_one_cycle :
  assert property (@(posedge clk) disable iff (in_reset) apb_pready |=> !apb_pready);

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (in_reset) access |=> apb_pready);

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (in_reset) apb_pslverr |-> apb_pready);

  a_prdata_zero_on_error :
  assert property (@(posedge clk) disable iff (in_reset) apb_pslverr |-> apb_prdata == '0);

  a_prdata_zero_on_write :
  assert property (@(posedge clk) disable iff (in_reset) write_access |=> apb_prdata == '0);

  a_partial_strobe_refused :
  assert property (@(posedge clk) disable iff (in_reset)
      write_access && !full_strobe |=> apb_pslverr);

  // the requester keeps the access up to its completion
  a_master_holds_access :
  assert property (@(posedge clk) disable iff (in_reset)
      access_q |-> apb_psel && apb_penable && request == request_q);

  // commit and generations
  a_commit_at_boundary :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_commit |-> boundary_q && cfg_commit_pending);

  // a commit pending or written in the cycle before the boundary is carried out at it
  a_commit_when_due :
  assert property (@(posedge clk) disable iff (in_reset) cfg_commit == commit_due_q);

  a_wshift_new_shadow :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_commit |-> cfg_wshift_new == (cfg_bank ? cfg_bank0_wshift : cfg_bank1_wshift));

  a_active_copies :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_active_out == (cfg_bank ? cfg_bank1_active : cfg_bank0_active));

  a_limits_next :
  assert property (@(posedge clk) disable iff (in_reset)
      limits_next_q == (cfg_bank ? cfg_bank1_limits : cfg_bank0_limits));

  // profile read of the op at S8
  a_profile_registered :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_s9_weight == weight_s9 && cfg_s9_floor == floor_s9);

  // an op reads the bank it was stamped with, so a bank that is not active is read only before
  // the refill that follows its commit
  a_profile_before_refill :
  assert property (@(posedge clk) disable iff (in_reset)
      stamped_age == 4'd9 && lk_s8_prof_bank != cfg_bank |-> cfg_commit_pending);

  a_gen_steps_with_commit :
  assert property (@(posedge clk) disable iff (in_reset)
      commit_q |-> cfg_gen == gen_q + 8'd1 && cfg_bank != bank_q);

  a_gen_holds_without_commit :
  assert property (@(posedge clk) disable iff (in_reset)
      !commit_q |-> cfg_gen == gen_q && cfg_bank == bank_q);

  a_active_bank_holds :
  assert property (@(posedge clk) disable iff (in_reset) !commit_q |-> active_state == active_q);

  a_commit_write_pends :
  assert property (@(posedge clk) disable iff (in_reset)
      write_access && full_strobe && addr == AFD_REG_COMMIT && apb_pwdata[0] && !cfg_commit_pending
      |=> cfg_commit_pending && !apb_pslverr);

  a_commit_write_refused :
  assert property (@(posedge clk) disable iff (in_reset)
      write_access && addr == AFD_REG_COMMIT && cfg_commit_pending |=> apb_pslverr);

  a_shadow_write_refused :
  assert property (@(posedge clk) disable iff (in_reset)
      write_access && shadow_addr && cfg_commit_pending |=> apb_pslverr);

  a_banks_hold_while_pending :
  assert property (@(posedge clk) disable iff (in_reset)
      hold_q |-> {cfg_bank0_state, cfg_bank1_state} == banks_q);

  a_refill_after_drain :
  assert property (@(posedge clk) disable iff (in_reset) cfg_refill == commit_history[CHK_DRAIN-1]);

  a_pending_until_refill :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_commit_pending && !cfg_refill |=> cfg_commit_pending);

  a_pending_clears_at_refill :
  assert property (@(posedge clk) disable iff (in_reset) cfg_refill |=> !cfg_commit_pending);

  a_banks_equal_after_refill :
  assert property (@(posedge clk) disable iff (in_reset)
      refill_q |-> cfg_bank0_state == cfg_bank1_state);

  // lfsr seed, 31 bits and never zero
  a_seed_nonzero :
  assert property (@(posedge clk) disable iff (in_reset) cfg_seed != '0);

  a_seed_holds :
  assert property (@(posedge clk) disable iff (in_reset) !cfg_seed_load |-> cfg_seed == seed_q);

  a_seed_write :
  assert property (@(posedge clk) disable iff (in_reset)
      seed_write && apb_pwdata[AFD_SEED_W-1:0] != '0
      |=> !apb_pslverr && cfg_seed_load && cfg_seed == $past(apb_pwdata[AFD_SEED_W-1:0]));

  a_seed_zero_refused :
  assert property (@(posedge clk) disable iff (in_reset)
      write_access && addr == AFD_REG_LFSR_SEED && apb_pwdata[AFD_SEED_W-1:0] == '0
      |=> apb_pslverr && !cfg_seed_load && cfg_seed == seed_q);

  a_seed_read :
  assert property (@(posedge clk) disable iff (in_reset)
      access && !apb_pwrite && addr == AFD_REG_LFSR_SEED
      |=> !apb_pslverr && apb_prdata == 32'($past(cfg_seed)));

  // request pulses
  a_seed_load_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_seed_load |-> apb_pready && !apb_pslverr ##1 !cfg_seed_load);

  a_init_req_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_init_req |-> apb_pready && !apb_pslverr ##1 !cfg_init_req);

  a_cmd_req_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_cmd_req |-> apb_pready && !apb_pslverr ##1 !cfg_cmd_req);

  a_flush_req_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_flush_req |-> apb_pready && !apb_pslverr ##1 !cfg_flush_req);

  a_snap_req_pulse :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_snap_req |-> apb_pready && !apb_pslverr ##1 !cfg_snap_req);

  // table command status
  a_busy_done_exclusive :
  assert property (@(posedge clk) disable iff (in_reset) !(cfg_cmd_busy && cfg_cmd_done));

  a_result_while_busy :
  assert property (@(posedge clk) disable iff (in_reset) lk_cres_valid |-> cfg_cmd_busy);

  a_result_ends_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      lk_cres_valid |=> !cfg_cmd_busy && cfg_cmd_done);

  a_cmd_req_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      cfg_cmd_req |-> cfg_cmd_busy && cfg_cmd_kind >= AFD_OPK_INSTALL && cfg_cmd_kind <= AFD_OPK_READ);

  a_busy_rises_with_req :
  assert property (@(posedge clk) disable iff (in_reset) cfg_cmd_busy && !busy_q |-> cfg_cmd_req);

  a_busy_falls_with_result :
  assert property (@(posedge clk) disable iff (in_reset)
      !cfg_cmd_busy && busy_q |-> result_q && cfg_cmd_done);

  a_cmd_write_refused_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      write_access && addr == AFD_REG_CMD_CTRL && cfg_cmd_busy |=> apb_pslverr);

  // flush
  a_flush_busy_from_req :
  assert property (@(posedge clk) disable iff (in_reset) cfg_flush_req |-> cfg_flush_busy);

  a_flush_write_refused_busy :
  assert property (@(posedge clk) disable iff (in_reset)
      write_access && addr == AFD_REG_FLUSH && cfg_flush_busy |=> apb_pslverr);

  // coverage
  c_commit_in_completion_cycle :
  cover property (@(posedge clk) disable iff (in_reset) cfg_commit && commit_write_q);

  c_old_bank_profile :
  cover property (@(posedge clk) disable iff (in_reset)
      lk_s8_prof_bank != cfg_bank && lk_s8_prof != '0);

  c_shadow_write_refused :
  cover property (@(posedge clk) disable iff (in_reset)
      write_access && shadow_addr && cfg_commit_pending ##1 apb_pslverr);

  c_refill :
  cover property (@(posedge clk) disable iff (in_reset) cfg_refill);

  c_seed_zero_refused :
  cover property (@(posedge clk) disable iff (in_reset)
      write_access && addr == AFD_REG_LFSR_SEED && apb_pwdata[AFD_SEED_W-1:0] == '0);

  c_seed_high_bit :
  cover property (@(posedge clk) disable iff (in_reset) seed_write && apb_pwdata[31]);

  c_cmd_result :
  cover property (@(posedge clk) disable iff (in_reset) lk_cres_valid);

endmodule
