bind brc_afd_counters brc_afd_counters_chk #(
    .EPOCH_W(EPOCH_W)
) u_counters_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dec_cnt_valid    (dec_cnt_valid),
    .dec_cnt_admit    (dec_cnt_admit),
    .dec_cnt_cls      (dec_cnt_cls),
    .dec_cnt_len      (dec_cnt_len),
    .cfg_snap_req     (cfg_snap_req),
    .cfg_snap_cls     (cfg_snap_cls),
    .cnt_snap_adm_pkt (cnt_snap_adm_pkt),
    .cnt_snap_adm_byte(cnt_snap_adm_byte),
    .cnt_snap_drp_pkt (cnt_snap_drp_pkt),
    .cnt_snap_drp_byte(cnt_snap_drp_byte),
    .cnt_adm_pkt      (cnt_adm_pkt),
    .cnt_adm_byte     (cnt_adm_byte),
    .cnt_drp_pkt      (cnt_drp_pkt),
    .cnt_drp_byte     (cnt_drp_byte)
);
