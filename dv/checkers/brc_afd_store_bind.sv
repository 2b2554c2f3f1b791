bind brc_afd_store brc_afd_store_chk #(
    .EPOCH_W(EPOCH_W)
) u_store_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lk_s3_valid  (lk_s3_valid),
    .lk_s3_set    (lk_s3_set),
    .st_s6_row    (st_s6_row),
    .lk_s7_cls    (lk_s7_cls),
    .st_s7_shared (st_s7_shared),
    .lk_s7_sh_we  (lk_s7_sh_we),
    .lk_s7_sh_rate(lk_s7_sh_rate),
    .lk_s8_we     (lk_s8_we),
    .lk_s8_set    (lk_s8_set),
    .lk_s8_row    (lk_s8_row),
    .st_s4_valid  (st_s4_valid),
    .st_s4_loc    (st_s4_loc),
    .st_s8_copy   (st_s8_copy),
    .st_ram_rd    (st_ram_rd),
    .st_ram_wr    (st_ram_wr),
    .st_s5_loc    (st_s5_loc)
);
