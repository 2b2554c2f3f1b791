[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -G EPOCH_W=6 --top brc_afd_fwd_formal --blackboxed-module brc_afd_hash brc_ram_1rw.v brc_regfile_1r1w.v brc_afd_hash.v brc_afd_meter_roll.v brc_afd_update.v brc_afd_lookup.v brc_afd_store_bank.v brc_afd_store.v brc_afd_fwd_formal.sv
hierarchy -top brc_afd_fwd_formal
cutpoint -blackbox
proc
setundef -anyseq
prep -top brc_afd_fwd_formal
select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u
cover: select -assert-min 1 t:$cover t:$check r:FLAVOR=cover %i %u

[files]
rtl/include/brc_afd_params.vh
rtl/include/brc_afd_widths.vh
rtl/include/brc_afd_op.vh
rtl/lib/brc_ram_1rw.v
rtl/lib/brc_regfile_1r1w.v
rtl/brc_afd_hash.v
rtl/brc_afd_meter_roll.v
rtl/brc_afd_update.v
rtl/brc_afd_lookup.v
rtl/brc_afd_store_bank.v
rtl/brc_afd_store.v
formal/brc_afd_fwd_formal.sv
