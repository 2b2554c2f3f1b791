bind brc_afd_decide brc_afd_decide_chk #(
    .EPOCH_W(EPOCH_W)
) u_decide_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .res_r_s8     (lk_res_s8[AFD_RS_CPREV+:AFD_CNT_W]),
    .res_c_s8     (lk_res_s8[AFD_RS_CT+:AFD_CNT_W]),
    .vrd_valid    (vrd_valid),
    .vrd_ready    (vrd_ready),
    .vrd_admit    (vrd_admit),
    .vrd_shared   (vrd_shared),
    .vrd_flow     (vrd_flow),
    .vrd_class    (vrd_class),
    .vrd_gen      (vrd_gen),
    .dec_vrd_pop  (dec_vrd_pop),
    .dec_vrd_space(dec_vrd_space),
    .dec_cnt_valid(dec_cnt_valid),
    .dec_valid_s11(dec_valid_s11),
    .dec_valid_s12(dec_valid_s12),
    .dec_admit_s12(dec_admit_s12),
    .dec_tp_s11   (dec_tp_s11),
    .dec_tc_s11   (dec_tc_s11),
    .dec_fp_s11   (dec_fp_s11),
    .dec_fc_s11   (dec_fc_s11)
);
