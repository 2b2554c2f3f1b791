[tasks]
slots
period
ends
cmd
mark
scrub
flush

[options]
mode prove
ends: depth 4

[engines]
~ends: abc pdr
ends: smtbmc bitwuzla

[script]
read_slang -I . -G EPOCH_W=6 --top brc_afd_sched_formal brc_afd_sched.v brc_afd_sched_formal.sv
prep -top brc_afd_sched_formal
select -assert-count 1 c:m_cmd_space
~ends: chformal -assume -remove c:m_epoch_step c:m_window_min
slots: chformal -assert -remove c:a_cmd_bound c:a_mark_bound c:a_scrub_* c:a_late_* c:a_flush_bound
slots: select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u
period: chformal -assert -remove c:* c:a_scrub_s* c:a_scrub_restart %u c:a_scrub_late_* %u %d
period: select -assert-count 6 t:$assert t:$check r:FLAVOR=assert %i %u
ends: chformal -assert2assume c:a_scrub_bound
ends: chformal -assert -remove c:* c:a_scrub_ends c:a_scrub_start %u c:a_scrub_model %u c:a_scrub_index_range %u c:a_scrub_turn %u c:a_late_* %u %d
ends: select -assert-count 8 t:$assert t:$check r:FLAVOR=assert %i %u
cmd: chformal -assert -remove c:* c:a_cmd_bound %d
cmd: select -assert-count 1 t:$assert t:$check r:FLAVOR=assert %i %u
mark: chformal -assert -remove c:* c:a_mark_bound %d
mark: select -assert-count 1 t:$assert t:$check r:FLAVOR=assert %i %u
slots: chformal -assume -remove c:m_cmd_space
period: chformal -assume -remove c:m_cmd_space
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
