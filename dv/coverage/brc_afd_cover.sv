module brc_afd_cover #(
    parameter int EPOCH_W = 12
) (
    clk,
    rst_n,
    core_rst_n,
    desc_valid,
    desc_ready,
    desc_sig,
    desc_class,
    desc_len,
    vrd_valid,
    vrd_ready,
    vrd_shared,
    q_depth,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pready,
    apb_pslverr,
    mtr_boundary,
    mtr_kc,
    cfg_commit,
    cfg_armin_next,
    cfg_armax_next,
    fs_ar,
    fs_step,
    fs_avg_low,
    fs_held_visited,
    sch_op_s1,
    sch_init_busy,
    sch_scrub_active,
    sch_scrub_start,
    sch_scrub_shift,
    cfg_scrub_shift,
    take_s0,
    lk_s7_kind,
    lk_s7_cls,
    lk_s7_set,
    lk_s7_tag,
    lk_s7_view,
    lk_s7_live,
    lk_s7_hit,
    lk_s7_we,
    lk_s7_new_key,
    lk_res_s8
);

  /* verilator lint_off UNUSEDPARAM */
  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"
  `include "brc_afd_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDSIGNAL */
  input logic clk;
  input logic rst_n;
  input logic core_rst_n;
  input logic desc_valid;
  input logic desc_ready;
  input logic [AFD_SIG_W-1:0] desc_sig;
  input logic [AFD_CLS_W-1:0] desc_class;
  input logic [AFD_LEN_W-1:0] desc_len;
  input logic vrd_valid;
  input logic vrd_ready;
  input logic vrd_shared;
  input logic [AFD_NUM_CLS*AFD_QD_W-1:0] q_depth;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pwrite;
  input logic [11:0] apb_paddr;
  input logic [31:0] apb_pwdata;
  input logic apb_pready;
  input logic apb_pslverr;
  input logic mtr_boundary;
  input logic [AFD_KSH_W-1:0] mtr_kc;
  input logic cfg_commit;
  input logic [AFD_NUM_CLS*AFD_AR_W-1:0] cfg_armin_next;
  input logic [AFD_NUM_CLS*AFD_AR_W-1:0] cfg_armax_next;
  input logic [AFD_NUM_CLS*AFD_AR_W-1:0] fs_ar;
  input logic fs_step;
  input logic fs_avg_low;
  input logic fs_held_visited;
  input logic [AFD_OP_W-1:0] sch_op_s1;
  input logic sch_init_busy;
  input logic sch_scrub_active;
  input logic sch_scrub_start;
  input logic [AFD_SHIFT_W-1:0] sch_scrub_shift;
  input logic [AFD_SHIFT_W-1:0] cfg_scrub_shift;
  input logic [4:0] take_s0;
  input logic [AFD_OPK_W-1:0] lk_s7_kind;
  input logic [AFD_CLS_W-1:0] lk_s7_cls;
  input logic [AFD_SET_W-1:0] lk_s7_set;
  input logic [AFD_TAG_W-1:0] lk_s7_tag;
  input logic [AFD_ROW_W-1:0] lk_s7_view;
  input logic [AFD_NUM_WAYS-1:0] lk_s7_live;
  input logic [AFD_NUM_WAYS-1:0] lk_s7_hit;
  input logic [AFD_NUM_WAYS-1:0] lk_s7_we;
  input logic [AFD_NUM_WAYS-1:0] lk_s7_new_key;
  input logic [AFD_RS_W-1:0] lk_res_s8;
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int Credits = AFD_CREDITS;
  localparam int Latency = AFD_LATENCY;

  wire accept = desc_valid && desc_ready;
  wire transfer = vrd_valid && vrd_ready;
  wire [11:0] addr = {apb_paddr[11:2], 2'b00};
  wire write_done = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;
  wire write_refused = apb_psel && apb_penable && apb_pready && apb_pwrite && apb_pslverr;

  // port-side bookkeeping
  int outstanding;
  logic [Latency-1:0] accept_hist;
  logic [Latency*AFD_CLS_W-1:0] class_hist;
  int evict_age;
  logic [AFD_SET_W-1:0] evict_set;
  logic [AFD_TAG_W-1:0] evict_tag;
  logic [AFD_CLS_W-1:0] evict_cls;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      outstanding <= 0;
      accept_hist <= '0;
      class_hist  <= '0;
    end else begin
      outstanding <= outstanding + int'(accept) - int'(transfer);
      accept_hist <= {accept_hist[Latency-2:0], accept};
      class_hist  <= {class_hist[(Latency-1)*AFD_CLS_W-1:0], desc_class};
    end
  end

  // verdicts already written to the verdict FIFO
  wire [5:0] in_flight = 6'($countones(accept_hist[Latency-2:0]));
  wire [5:0] fifo_count = 6'(outstanding) - in_flight;
  wire forced = !desc_ready && !sch_init_busy && outstanding < Credits;
  wire [AFD_CLS_W-1:0] counted_cls = class_hist[(Latency-1)*AFD_CLS_W+:AFD_CLS_W];
  wire counted_now = accept_hist[Latency-1];

  // S7 view
  wire desc_s7 = lk_s7_kind == AFD_OPK_DESC;
  wire install_s7 = lk_s7_kind == AFD_OPK_INSTALL;
  wire delete_s7 = lk_s7_kind == AFD_OPK_DELETE;
  wire evict_s7 = install_s7 && !(|lk_s7_hit) && |(lk_s7_we & lk_s7_live);
  wire remove_s7 = evict_s7 || (delete_s7 && |lk_s7_hit);
  logic [AFD_NUM_WAYS-1:0] victim_s7;
  logic [AFD_TAG_W-1:0] victim_tag;
  logic [AFD_CLS_W-1:0] victim_cls;

  always_comb begin
    victim_s7  = evict_s7 ? (lk_s7_we & lk_s7_live) : lk_s7_hit;
    victim_tag = '0;
    victim_cls = '0;
    for (int w = 0; w < AFD_NUM_WAYS; w++) begin
      if (victim_s7[w]) begin
        victim_tag = lk_s7_view[w*AFD_ENTRY_W+AFD_E_TAG+:AFD_TAG_W];
        victim_cls = lk_s7_view[w*AFD_ENTRY_W+AFD_E_CLS+:AFD_CLS_W];
      end
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      evict_age <= 1000;
      evict_set <= '0;
      evict_tag <= '0;
      evict_cls <= '0;
    end else if (remove_s7) begin
      evict_age <= 1;
      evict_set <= lk_s7_set;
      evict_tag <= victim_tag;
      evict_cls <= victim_cls;
    end else if (evict_age < 1000) begin
      evict_age <= evict_age + 1;
    end
  end

  wire [AFD_OPK_W-1:0] kind_s1 = sch_op_s1[AFD_OP_KIND+:AFD_OPK_W];
  wire [AFD_CLS_W-1:0] cls_s1 = sch_op_s1[AFD_OP_CLS+:AFD_CLS_W];
  wire [AFD_CNT_W-1:0] ct_s8 = lk_res_s8[AFD_RS_CT+:AFD_CNT_W];

  // generation and windows
  c_commit_at_boundary :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      write_done && addr == AFD_REG_COMMIT && apb_pwdata[0] && mtr_boundary && cfg_commit);

  c_commit_after_boundary :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      mtr_boundary ##1 write_done && addr == AFD_REG_COMMIT && apb_pwdata[0]);

  c_same_flow_rollover :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      accept && mtr_boundary ##1 accept && desc_sig == $past(desc_sig) && desc_class == $past(desc_class));

  for (genvar k = 0; k <= 6; k++) begin : g_window
    c_window_length :
    cover property (@(posedge clk) disable iff (!core_rst_n) mtr_boundary && mtr_kc == k);
  end

  // flow table
  c_insert_then_hit :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      desc_s7 && |lk_s7_new_key ##1 desc_s7 && |lk_s7_hit && lk_s7_hit == $past(lk_s7_new_key) &&
      lk_s7_set == $past(lk_s7_set) && lk_s7_tag == $past(lk_s7_tag) && lk_s7_cls == $past(lk_s7_cls));

  c_shared_fallback :
  cover property (@(posedge clk) disable iff (!core_rst_n) transfer && vrd_shared);

  c_evict_by_install :
  cover property (@(posedge clk) disable iff (!core_rst_n) evict_s7);

  // a descriptor within six cycles behind the removal was in S1 to S6 when its flow went
  c_removed_flow_in_flight :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      desc_s7 && evict_age <= 6 && lk_s7_set == evict_set && lk_s7_tag == evict_tag &&
      lk_s7_cls == evict_cls);

  c_ct_saturated :
  cover property (@(posedge clk) disable iff (!core_rst_n) lk_res_s8[AFD_RS_DESC] && ct_s8 == AFD_CNT_MAX);

  c_flush_mark_then_desc :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      kind_s1 == AFD_OPK_FLUSH_MARK ##1 kind_s1 == AFD_OPK_DESC && cls_s1 == $past(cls_s1));

  // slots and credits
  c_forced_mark :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      forced && take_s0[4] && !$past(sch_init_busy) && !$past(sch_init_busy, 2));

  c_forced_cmd :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      forced && take_s0[3] && !$past(sch_init_busy) && !$past(sch_init_busy, 2));

  c_forced_flush_visit :
  cover property (@(posedge clk) disable iff (!core_rst_n) forced && take_s0[1]);

  c_forced_scrub_visit :
  cover property (@(posedge clk) disable iff (!core_rst_n) forced && take_s0[0] && sch_scrub_active);

  // scrub period, where sch_scrub_shift still holds the period of the last pass when the next starts
  logic scrub_started;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) scrub_started <= 1'b0;
    else if (sch_scrub_start) scrub_started <= 1'b1;
  end

  c_scrub_cfg_in_pass :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      sch_scrub_active && cfg_scrub_shift != $past(cfg_scrub_shift));

  c_scrub_period_change :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      sch_scrub_start && !sch_scrub_active && scrub_started && cfg_scrub_shift != sch_scrub_shift);

  c_scrub_replace_period :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      sch_scrub_start && sch_scrub_active && cfg_scrub_shift != sch_scrub_shift);

  c_credit_stall :
  cover property (@(posedge clk) disable iff (!core_rst_n) desc_valid && !desc_ready && outstanding == Credits);

  c_verdict_fifo_full :
  cover property (@(posedge clk) disable iff (!core_rst_n) fifo_count == 6'(Credits));

  // init sweep
  c_init_restart :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      sch_init_busy && write_done &&
      (addr == AFD_REG_HASH_KEY_LO || addr == AFD_REG_HASH_KEY_HI || addr == AFD_REG_AGE_LIMIT));

  c_cmd_during_init :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      sch_init_busy && write_done && addr == AFD_REG_CMD_CTRL);

  c_accept_after_init :
  cover property (@(posedge clk) disable iff (!core_rst_n) sch_init_busy ##1 !sch_init_busy ##[1:2] accept);

  // fair share, per class
  for (genvar c = 0; c < AFD_NUM_CLS; c++) begin : g_class
    wire [AFD_AR_W-1:0] ar = fs_ar[c*AFD_AR_W+:AFD_AR_W];

    c_ar_at_armin :
    cover property (@(posedge clk) disable iff (!core_rst_n) ar == cfg_armin_next[c*AFD_AR_W+:AFD_AR_W]);

    c_ar_at_armax :
    cover property (@(posedge clk) disable iff (!core_rst_n) ar == cfg_armax_next[c*AFD_AR_W+:AFD_AR_W]);

    c_q_depth_saturated :
    cover property (@(posedge clk) disable iff (!core_rst_n) &q_depth[c*AFD_QD_W+:AFD_QD_W]);
  end

  // steps below QMIN
  c_low_step_not_held :
  cover property (@(posedge clk) disable iff (!core_rst_n) fs_step && fs_avg_low && !fs_held_visited);

  c_low_step_held :
  cover property (@(posedge clk) disable iff (!core_rst_n) fs_step && fs_avg_low && fs_held_visited);

  // registers meeting traffic
  c_seed_write_at_accept :
  cover property (@(posedge clk) disable iff (!core_rst_n) write_done && addr == AFD_REG_LFSR_SEED && accept);

  c_key_write_under_traffic :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      write_done && (addr == AFD_REG_HASH_KEY_LO || addr == AFD_REG_HASH_KEY_HI) && outstanding != 0);

  c_snapshot_at_count :
  cover property (@(posedge clk) disable iff (!core_rst_n)
      write_done && addr == AFD_REG_SNAP_CTRL && counted_now && counted_cls == apb_pwdata[AFD_CLS_W-1:0]);

  c_second_flush_refused :
  cover property (@(posedge clk) disable iff (!core_rst_n) write_refused && addr == AFD_REG_FLUSH);

  c_zero_length :
  cover property (@(posedge clk) disable iff (!core_rst_n) accept && desc_len == '0);

  c_max_length :
  cover property (@(posedge clk) disable iff (!core_rst_n) accept && &desc_len);

  // resets, sampled on the raw input
  c_reset_under_traffic :
  cover property (@(posedge clk) core_rst_n && outstanding != 0 ##1 !rst_n);

  c_access_at_t0 :
  cover property (@(posedge clk) !core_rst_n ##1 core_rst_n && apb_psel && apb_penable);

  c_offer_at_t0 :
  cover property (@(posedge clk) !core_rst_n ##1 core_rst_n && desc_valid);
endmodule
