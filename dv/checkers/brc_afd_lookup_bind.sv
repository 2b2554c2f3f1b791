bind brc_afd_lookup brc_afd_lookup_chk #(
    .EPOCH_W(EPOCH_W)
) u_lookup_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .kind_s3        (lk_op_s3[AFD_OPK_W-1:0]),
    .lk_s3_valid    (lk_s3_valid),
    .lk_s3_init     (lk_s3_init),
    .kind_s6        (lk_op_s6[AFD_OPK_W-1:0]),
    .set_s6         (lk_set_s6),
    .st_s6_row      (st_s6_row),
    .row_s6         (lk_row_s6),
    .kind_s7        (lk_op_s7[AFD_OPK_W-1:0]),
    .cls_s7         (lk_cls_s7),
    .hit_s7         (u_update.lk_hit_first_s7),
    .we_s7          (lk_we_s7),
    .sh_we_s7       (lk_shared_we_s7),
    .shared_s7      (lk_shared_s7),
    .lk_s8_we       (lk_s8_we),
    .lk_s8_set      (lk_s8_set),
    .lk_s8_row      (lk_s8_row),
    .lk_res_s8      (lk_res_s8),
    .lk_s8_prof_bank(lk_s8_prof_bank),
    .lk_s8_prof     (lk_s8_prof),
    .lk_cres_valid  (lk_cres_valid),
    .lk_cres_fail   (lk_cres_fail),
    .lk_cres_hit    (lk_cres_hit),
    .lk_cres_flow   (lk_cres_flow)
);
