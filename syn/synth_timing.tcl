# Recovery and removal checks are left out before placement, because the
# synchronized reset is not yet buffered and its fanout makes them meaningless.
# The flow sources this file inside a procedure, so the variables are named
# with their namespace.
set ::sta_recovery_removal_checks_enabled 0

# Data pins are timed with the clear and preset arcs off, as in the unit
# layouts, because through those arcs the slew of the unbuffered reset net
# reaches every register output. Where the constraints turn the arcs on, the
# fall of rst_n is then timed to the outputs in a group of its own and listed
# after the data pins.
set reset_assertion [expr { $::sta_preset_clear_arcs_enabled \
  && [llength [get_ports -quiet rst_n]] > 0 }]
set ::sta_preset_clear_arcs_enabled 0

set timing_report $::env(REPORTS_DIR)/synth_timing.rpt
set path_limit 200

# one line a path, worst first, in the form scripts/synth_report.py reads
proc brc_path_list { report group limit heading end } {
  set paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
    -group_path_count $limit -endpoint_path_count 1 -path_group $group]
  foreach line $heading {
    puts $report $line
  }
  puts $report "paths [llength $paths]"
  puts $report ""
  puts $report "slack startpoint endpoint"
  foreach path $paths {
    puts $report [format "%.1f %s %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  puts $report $end
}

set report [open $timing_report w]
brc_path_list $report core_clock $path_limit [list "corner WC" "checks setup on data pins" \
  "period [get_property [get_clocks core_clock] period]"] "end of paths"
close $report

# full detail of the worst paths for reading
report_checks -path_delay max -scenes WC -path_group core_clock \
  -group_path_count 10 -endpoint_path_count 1 -fields {fanout slew capacitance} -digits 1 \
  >> $timing_report

if { $reset_assertion } {
  set ::sta_preset_clear_arcs_enabled 1
  group_path -name reset_assertion -from [get_ports rst_n]

  set report [open $timing_report a]
  brc_path_list $report reset_assertion $path_limit \
    [list "" "reset assertion, reset net unbuffered"] "end of reset paths"
  close $report

  report_checks -path_delay max -scenes WC -path_group reset_assertion \
    -group_path_count 1 -endpoint_path_count 1 -fields {fanout slew capacitance} -digits 1 \
    >> $timing_report
}
