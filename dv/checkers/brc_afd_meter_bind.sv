bind brc_afd_meter brc_afd_meter_chk #(
    .EPOCH_W(EPOCH_W)
) u_meter_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_commit       (cfg_commit),
    .cfg_wshift_new   (cfg_wshift_new),
    .mtr_epoch        (mtr_epoch),
    .mtr_kc           (mtr_kc),
    .mtr_kp           (mtr_kp),
    .mtr_boundary     (mtr_boundary),
    .mtr_boundary_next(mtr_boundary_next),
    .mtr_count        (mtr_count)
);
