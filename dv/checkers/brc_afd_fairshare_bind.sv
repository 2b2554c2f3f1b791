bind brc_afd_fairshare brc_afd_fairshare_chk #(
    .EPOCH_W(EPOCH_W)
) u_fairshare_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_commit     (cfg_commit),
    .cfg_tupd       (cfg_tupd),
    .cfg_armin_next (cfg_armin_next),
    .cfg_armax_next (cfg_armax_next),
    .fs_ar          (fs_ar),
    .fs_update      (fs_update),
    .fs_update_count(fs_update_count),
    .fs_class       (fs_class),
    .fs_pending     (fs_pending),
    .fs_step        (fs_step),
    .dec_held       (dec_held),
    .fs_held        (fs_held),
    .mtr_boundary   (mtr_boundary),
    .fs_arrived     (fs_arrived),
    .fs_seen_current (fs_seen_current),
    .fs_seen_previous(fs_seen_previous)
);
