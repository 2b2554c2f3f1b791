dv/model/brc_afd_model_pkg.sv
dv/model/selftest/brc_afd_model_selftest.sv
