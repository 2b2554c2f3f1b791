bind brc_afd_lookup brc_afd_lookup_chk #(
    .EPOCH_W(EPOCH_W)
) u_lookup_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .kind_s3      (op_s3[AFD_OPK_W-1:0]),
    .lk_s3_valid  (lk_s3_valid),
    .kind_s7      (op_s7[AFD_OPK_W-1:0]),
    .hit_s7       (u_update.hit_first),
    .we_s7        (we_s7),
    .lk_s7_sh_we  (lk_s7_sh_we),
    .lk_s8_we     (lk_s8_we),
    .lk_s8_set    (lk_s8_set),
    .lk_res_s8    (lk_res_s8),
    .lk_cres_valid(lk_cres_valid),
    .lk_cres_fail (lk_cres_fail),
    .lk_cres_hit  (lk_cres_hit),
    .lk_cres_flow (lk_cres_flow)
);
