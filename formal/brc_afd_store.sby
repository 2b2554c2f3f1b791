[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -G EPOCH_W=6 --top brc_afd_store_formal --blackboxed-module brc_ram_1rw --blackboxed-module brc_regfile_1r1w brc_ram_1rw.v brc_regfile_1r1w.v brc_afd_store_bank.v brc_afd_store.v brc_afd_store_formal.sv
cutpoint -blackbox
prep -top brc_afd_store_formal
select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u

[files]
rtl/include/brc_afd_params.vh
rtl/include/brc_afd_widths.vh
rtl/lib/brc_ram_1rw.v
rtl/lib/brc_regfile_1r1w.v
rtl/brc_afd_store_bank.v
rtl/brc_afd_store.v
formal/brc_afd_store_formal.sv
