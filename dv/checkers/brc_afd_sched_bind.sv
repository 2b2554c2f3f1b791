bind brc_afd_sched brc_afd_sched_chk #(
    .EPOCH_W(EPOCH_W)
) u_sched_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .desc_valid      (desc_valid),
    .desc_ready      (desc_ready),
    .dec_vrd_pop     (dec_vrd_pop),
    .cfg_seed        (cfg_seed),
    .cfg_seed_load   (cfg_seed_load),
    .cfg_init_req    (cfg_init_req),
    .cfg_cmd_req     (cfg_cmd_req),
    .cfg_flush_req   (cfg_flush_req),
    .cfg_flush_cls   (cfg_flush_cls),
    .cfg_bank        (cfg_bank),
    .cfg_gen         (cfg_gen),
    .cfg_dprof       (cfg_dprof),
    .cfg_sprof       (cfg_sprof),
    .mtr_epoch       (mtr_epoch),
    .mtr_kc          (mtr_kc),
    .mtr_kp          (mtr_kp),
    .fs_ar           (fs_ar),
    .sch_op_s1       (sch_op_s1),
    .sch_init_start  (sch_init_start),
    .sch_init_busy   (sch_init_busy),
    .sch_flush_busy  (sch_flush_busy),
    .sch_scrub_active(sch_scrub_active),
    .sch_outstanding (sch_outstanding),
    .sch_lfsr        (sch_lfsr),
    .sch_init_index  (sch_init_index),
    .sch_scrub_index (sch_scrub_index),
    .sch_scrub_late  (sch_scrub_late),
    .sch_flush_run   (sch_flush_run),
    .take_s0         ({
      sch_take_mark_s0, sch_take_cmd_s0, sch_take_init_s0, sch_take_flush_s0, sch_take_scrub_s0
    })
);
