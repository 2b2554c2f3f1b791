`include "brc_afd_widths.vh"

module brc_afd_top #(
    parameter EPOCH_W = 12
) (
    input wire clk,
    input wire rst_n,

    input  wire                  desc_valid,
    output wire                  desc_ready,
    input  wire [`AFD_SIG_W-1:0] desc_sig,
    input  wire [`AFD_CLS_W-1:0] desc_class,
    input  wire [`AFD_LEN_W-1:0] desc_len,

    output wire                   vrd_valid,
    input  wire                   vrd_ready,
    output wire                   vrd_admit,
    output wire                   vrd_shared,
    output wire [`AFD_FLOW_W-1:0] vrd_flow,
    output wire [ `AFD_CLS_W-1:0] vrd_class,
    output wire [ `AFD_GEN_W-1:0] vrd_gen,

    input wire [`AFD_NUM_CLS*`AFD_QD_W-1:0] q_depth,

    input  wire                       apb_psel,
    input  wire                       apb_penable,
    input  wire                       apb_pwrite,
    input  wire [`AFD_APB_ADDR_W-1:0] apb_paddr,
    input  wire [`AFD_APB_DATA_W-1:0] apb_pwdata,
    input  wire [`AFD_APB_STRB_W-1:0] apb_pstrb,
    input  wire [`AFD_APB_PROT_W-1:0] apb_pprot,
    output wire [`AFD_APB_DATA_W-1:0] apb_prdata,
    output wire                       apb_pready,
    output wire                       apb_pslverr
);

  `include "brc_afd_params.vh"
  `include "brc_afd_op.vh"

  wire                               core_rst_n;

  // configuration
  wire                               cfg_bank;
  wire [              AFD_GEN_W-1:0] cfg_gen;
  wire                               cfg_commit;
  wire [              AFD_KSH_W-1:0] cfg_wshift_new;
  wire [             AFD_TUPD_W-1:0] cfg_tupd;
  wire [   AFD_NUM_CLS*AFD_QD_W-1:0] cfg_qmin;
  wire [   AFD_NUM_CLS*AFD_QD_W-1:0] cfg_qmax;
  wire [   AFD_NUM_CLS*AFD_AR_W-1:0] cfg_armin_next;
  wire [   AFD_NUM_CLS*AFD_AR_W-1:0] cfg_armax_next;
  wire [AFD_NUM_CLS*AFD_SHIFT_W-1:0] cfg_inc_sh;
  wire [AFD_NUM_CLS*AFD_SHIFT_W-1:0] cfg_dec_sh;
  wire [AFD_NUM_CLS*AFD_SHIFT_W-1:0] cfg_avg_sh;
  wire [ AFD_NUM_CLS*AFD_PROF_W-1:0] cfg_dprof;
  wire [ AFD_NUM_CLS*AFD_PROF_W-1:0] cfg_sprof;
  wire [           AFD_WEIGHT_W-1:0] cfg_s9_weight;
  wire [            AFD_FLOOR_W-1:0] cfg_s9_floor;
  wire [             AFD_SEED_W-1:0] cfg_seed;
  wire                               cfg_seed_load;
  wire                               cfg_init_req;
  wire [              AFD_SIG_W-1:0] cfg_hash_key;
  wire [              AFD_AGE_W-1:0] cfg_age_limit;
  wire [            AFD_SHIFT_W-1:0] cfg_scrub_shift;
  wire                               cfg_cmd_req;
  wire [              AFD_OPK_W-1:0] cfg_cmd_kind;
  wire [              AFD_SIG_W-1:0] cfg_cmd_sig;
  wire [              AFD_CLS_W-1:0] cfg_cmd_cls;
  wire [             AFD_PROF_W-1:0] cfg_cmd_prof;
  wire                               cfg_cmd_pin;
  wire [             AFD_FLOW_W-1:0] cfg_cmd_index;
  wire                               cfg_flush_req;
  wire [              AFD_CLS_W-1:0] cfg_flush_cls;
  wire                               cfg_snap_req;
  wire [              AFD_CLS_W-1:0] cfg_snap_cls;

  // scheduler
  wire [               AFD_OP_W-1:0] sch_op_s1;
  wire                               sch_init_start;
  wire                               sch_init_busy;
  wire                               sch_flush_busy;
  wire                               sch_scrub_active;

  // rate meter
  wire [                EPOCH_W-1:0] mtr_epoch;
  wire [              AFD_KSH_W-1:0] mtr_kc;
  wire [              AFD_KSH_W-1:0] mtr_kp;
  wire                               mtr_boundary;
  wire                               mtr_boundary_next;

  // fair share
  wire [   AFD_NUM_CLS*AFD_AR_W-1:0] fs_ar;

  // flow lookup
  wire                               lk_s3_valid;
  wire                               lk_s3_init;
  wire [              AFD_SET_W-1:0] lk_s3_set;
  wire [           AFD_NUM_WAYS-1:0] lk_s8_we;
  wire [              AFD_SET_W-1:0] lk_s8_set;
  wire [              AFD_ROW_W-1:0] lk_s8_row;
  wire [               AFD_RS_W-1:0] lk_res_s8;
  wire                               lk_s8_prof_bank;
  wire [             AFD_PROF_W-1:0] lk_s8_prof;
  wire                               lk_cres_valid;
  wire                               lk_cres_fail;
  wire                               lk_cres_hit;
  wire                               lk_cres_live;
  wire [             AFD_FLOW_W-1:0] lk_cres_flow;
  wire [            AFD_ENTRY_W-1:0] lk_cres_entry;

  // flow state store
  wire [              AFD_ROW_W-1:0] st_s6_row;

  // drop decision
  wire                               dec_vrd_pop;
  wire                               dec_cnt_valid;
  wire                               dec_cnt_admit;
  wire [              AFD_CLS_W-1:0] dec_cnt_cls;
  wire [              AFD_LEN_W-1:0] dec_cnt_len;
  wire [            AFD_NUM_CLS-1:0] dec_held;

  // counters
  wire [          AFD_PKT_CNT_W-1:0] cnt_snap_adm_pkt;
  wire [         AFD_BYTE_CNT_W-1:0] cnt_snap_adm_byte;
  wire [          AFD_PKT_CNT_W-1:0] cnt_snap_drp_pkt;
  wire [         AFD_BYTE_CNT_W-1:0] cnt_snap_drp_byte;

  brc_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  brc_afd_config #(
      .EPOCH_W(EPOCH_W)
  ) u_config (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_pwdata       (apb_pwdata),
      .apb_pstrb        (apb_pstrb),
      .apb_pprot        (apb_pprot),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .mtr_boundary_next(mtr_boundary_next),
      .mtr_epoch        (mtr_epoch),
      .sch_init_start   (sch_init_start),
      .sch_init_busy    (sch_init_busy),
      .sch_flush_busy   (sch_flush_busy),
      .sch_scrub_active (sch_scrub_active),
      .lk_cres_valid    (lk_cres_valid),
      .lk_cres_fail     (lk_cres_fail),
      .lk_cres_hit      (lk_cres_hit),
      .lk_cres_live     (lk_cres_live),
      .lk_cres_flow     (lk_cres_flow),
      .lk_cres_entry    (lk_cres_entry),
      .fs_ar            (fs_ar),
      .cnt_snap_adm_pkt (cnt_snap_adm_pkt),
      .cnt_snap_adm_byte(cnt_snap_adm_byte),
      .cnt_snap_drp_pkt (cnt_snap_drp_pkt),
      .cnt_snap_drp_byte(cnt_snap_drp_byte),
      .lk_s8_prof_bank  (lk_s8_prof_bank),
      .lk_s8_prof       (lk_s8_prof),
      .cfg_s9_weight    (cfg_s9_weight),
      .cfg_s9_floor     (cfg_s9_floor),
      .cfg_bank         (cfg_bank),
      .cfg_gen          (cfg_gen),
      .cfg_commit       (cfg_commit),
      .cfg_wshift_new   (cfg_wshift_new),
      .cfg_tupd         (cfg_tupd),
      .cfg_qmin         (cfg_qmin),
      .cfg_qmax         (cfg_qmax),
      .cfg_armin_next   (cfg_armin_next),
      .cfg_armax_next   (cfg_armax_next),
      .cfg_inc_sh       (cfg_inc_sh),
      .cfg_dec_sh       (cfg_dec_sh),
      .cfg_avg_sh       (cfg_avg_sh),
      .cfg_dprof        (cfg_dprof),
      .cfg_sprof        (cfg_sprof),
      .cfg_seed         (cfg_seed),
      .cfg_seed_load    (cfg_seed_load),
      .cfg_init_req     (cfg_init_req),
      .cfg_hash_key     (cfg_hash_key),
      .cfg_age_limit    (cfg_age_limit),
      .cfg_scrub_shift  (cfg_scrub_shift),
      .cfg_cmd_req      (cfg_cmd_req),
      .cfg_cmd_kind     (cfg_cmd_kind),
      .cfg_cmd_sig      (cfg_cmd_sig),
      .cfg_cmd_cls      (cfg_cmd_cls),
      .cfg_cmd_prof     (cfg_cmd_prof),
      .cfg_cmd_pin      (cfg_cmd_pin),
      .cfg_cmd_index    (cfg_cmd_index),
      .cfg_flush_req    (cfg_flush_req),
      .cfg_flush_cls    (cfg_flush_cls),
      .cfg_snap_req     (cfg_snap_req),
      .cfg_snap_cls     (cfg_snap_cls)
  );

  brc_afd_sched #(
      .EPOCH_W(EPOCH_W)
  ) u_sched (
      .clk             (clk),
      .rst_n           (core_rst_n),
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

  brc_afd_meter #(
      .EPOCH_W(EPOCH_W)
  ) u_meter (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .cfg_commit       (cfg_commit),
      .cfg_wshift_new   (cfg_wshift_new),
      .mtr_epoch        (mtr_epoch),
      .mtr_kc           (mtr_kc),
      .mtr_kp           (mtr_kp),
      .mtr_boundary     (mtr_boundary),
      .mtr_boundary_next(mtr_boundary_next)
  );

  brc_afd_fairshare #(
      .EPOCH_W(EPOCH_W)
  ) u_fairshare (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .q_depth       (q_depth),
      .cfg_commit    (cfg_commit),
      .cfg_tupd      (cfg_tupd),
      .cfg_qmin      (cfg_qmin),
      .cfg_qmax      (cfg_qmax),
      .cfg_armin_next(cfg_armin_next),
      .cfg_armax_next(cfg_armax_next),
      .cfg_inc_sh    (cfg_inc_sh),
      .cfg_dec_sh    (cfg_dec_sh),
      .cfg_avg_sh    (cfg_avg_sh),
      .mtr_boundary  (mtr_boundary),
      .dec_cnt_valid (dec_cnt_valid),
      .dec_cnt_cls   (dec_cnt_cls),
      .dec_held      (dec_held),
      .fs_ar         (fs_ar)
  );

  brc_afd_lookup #(
      .EPOCH_W(EPOCH_W)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (core_rst_n),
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

  brc_afd_store #(
      .EPOCH_W(EPOCH_W)
  ) u_store (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .lk_s3_valid(lk_s3_valid),
      .lk_s3_init (lk_s3_init),
      .lk_s3_set  (lk_s3_set),
      .st_s6_row  (st_s6_row),
      .lk_s8_we   (lk_s8_we),
      .lk_s8_set  (lk_s8_set),
      .lk_s8_row  (lk_s8_row)
  );

  brc_afd_decide #(
      .EPOCH_W(EPOCH_W)
  ) u_decide (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .lk_res_s8    (lk_res_s8),
      .cfg_s9_weight(cfg_s9_weight),
      .cfg_s9_floor (cfg_s9_floor),
      .vrd_valid    (vrd_valid),
      .vrd_ready    (vrd_ready),
      .vrd_admit    (vrd_admit),
      .vrd_shared   (vrd_shared),
      .vrd_flow     (vrd_flow),
      .vrd_class    (vrd_class),
      .vrd_gen      (vrd_gen),
      .dec_vrd_pop  (dec_vrd_pop),
      .dec_cnt_valid(dec_cnt_valid),
      .dec_cnt_admit(dec_cnt_admit),
      .dec_cnt_cls  (dec_cnt_cls),
      .dec_cnt_len  (dec_cnt_len),
      .dec_held     (dec_held)
  );

  brc_afd_counters #(
      .EPOCH_W(EPOCH_W)
  ) u_counters (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .dec_cnt_valid    (dec_cnt_valid),
      .dec_cnt_admit    (dec_cnt_admit),
      .dec_cnt_cls      (dec_cnt_cls),
      .dec_cnt_len      (dec_cnt_len),
      .cfg_snap_req     (cfg_snap_req),
      .cfg_snap_cls     (cfg_snap_cls),
      .cnt_snap_adm_pkt (cnt_snap_adm_pkt),
      .cnt_snap_adm_byte(cnt_snap_adm_byte),
      .cnt_snap_drp_pkt (cnt_snap_drp_pkt),
      .cnt_snap_drp_byte(cnt_snap_drp_byte)
  );

endmodule
