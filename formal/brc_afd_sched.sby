[tasks]
slots
cmd
mark
scrub
flush

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . -G EPOCH_W=6 --top brc_afd_sched_formal brc_afd_sched.v brc_afd_sched_formal.sv
prep -top brc_afd_sched_formal
select -assert-count 1 c:m_cmd_space
slots: chformal -assert -remove c:a_cmd_bound c:a_mark_bound c:a_scrub_bound c:a_flush_bound
slots: select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u
cmd: chformal -assert -remove c:* c:a_cmd_bound %d
cmd: select -assert-count 1 t:$assert t:$check r:FLAVOR=assert %i %u
mark: chformal -assert -remove c:* c:a_mark_bound %d
mark: select -assert-count 1 t:$assert t:$check r:FLAVOR=assert %i %u
slots: chformal -assume -remove c:m_cmd_space
cmd: chformal -assume -remove c:m_cmd_space
mark: chformal -assume -remove c:m_cmd_space
scrub: chformal -assert -remove c:* c:a_scrub_bound %d
scrub: select -assert-count 1 t:$assert t:$check r:FLAVOR=assert %i %u
flush: chformal -assert -remove c:* c:a_flush_bound %d
flush: select -assert-count 1 t:$assert t:$check r:FLAVOR=assert %i %u

[files]
rtl/include/brc_afd_params.vh
rtl/include/brc_afd_widths.vh
rtl/include/brc_afd_op.vh
rtl/include/brc_afd_regs.vh
rtl/brc_afd_sched.v
formal/brc_afd_sched_formal.sv
