bind brc_afd_fairshare brc_afd_fairshare_chk #(
    .EPOCH_W(EPOCH_W)
) u_fairshare_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cfg_commit  (cfg_commit),
    .cfg_tupd    (cfg_tupd),
    .cfg_armin   (cfg_armin),
    .cfg_armax   (cfg_armax),
    .fs_ar       (fs_ar),
    .fs_upd      (fs_upd),
    .fs_upd_count(fs_upd_count)
);
