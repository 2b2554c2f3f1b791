-f rtl/brc_afd.f
dv/model/brc_afd_model_pkg.sv
dv/checkers/brc_fifo_chk.sv
dv/checkers/brc_fifo_bind.sv
dv/checkers/brc_afd_config_chk.sv
dv/checkers/brc_afd_config_bind.sv
dv/checkers/brc_afd_sched_chk.sv
dv/checkers/brc_afd_sched_bind.sv
dv/checkers/brc_afd_meter_chk.sv
dv/checkers/brc_afd_meter_bind.sv
dv/checkers/brc_afd_fairshare_chk.sv
dv/checkers/brc_afd_fairshare_bind.sv
dv/checkers/brc_afd_lookup_chk.sv
dv/checkers/brc_afd_lookup_bind.sv
dv/checkers/brc_afd_store_chk.sv
dv/checkers/brc_afd_store_bind.sv
dv/checkers/brc_afd_decide_chk.sv
dv/checkers/brc_afd_decide_bind.sv
dv/checkers/brc_afd_counters_chk.sv
dv/checkers/brc_afd_counters_bind.sv
dv/checkers/brc_afd_top_chk.sv
dv/checkers/brc_afd_top_bind.sv
dv/checkers/brc_afd_fwd_chk.sv
dv/checkers/brc_afd_fwd_bind.sv
dv/tb/brc_afd_tb_pkg.sv
dv/tests/brc_afd_tests_pkg.sv
dv/tests/brc_afd_gate_case_pkg.sv
+define+AFD_TB_TRAFFIC
dv/tb/brc_afd_traffic_pkg.sv
+define+AFD_TB_REVIEW
dv/tests/brc_afd_review_tests_pkg.sv
+define+AFD_TB_COV
dv/tests/brc_afd_cov_tests_pkg.sv
+define+AFD_TB_SWEEP
dv/tests/brc_afd_sweep_tests_pkg.sv
+define+AFD_TB_COMMIT
dv/tests/brc_afd_commit_tests_pkg.sv
+define+AFD_TB_LFSR
dv/tests/brc_afd_lfsr_tests_pkg.sv
+define+AFD_TB_TABLE
dv/tests/brc_afd_table_tests_pkg.sv
+define+AFD_TB_RECONFIG
dv/tests/brc_afd_reconfig_tests_pkg.sv
dv/coverage/brc_afd_cover.sv
dv/coverage/brc_afd_cover_bind.sv
dv/tb/brc_afd_tb.sv
