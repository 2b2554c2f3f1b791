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

set paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
  -group_path_count $path_limit -endpoint_path_count 1 -path_group core_clock]

set report [open $timing_report w]
puts $report "corner WC"
puts $report "checks setup on data pins"
puts $report "period [get_property [get_clocks core_clock] period]"
puts $report "paths [llength $paths]"
puts $report ""
puts $report "slack startpoint endpoint"
foreach path $paths {
  set slack [get_property $path slack]
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  puts $report [format "%.1f %s %s" $slack $start $end]
}
puts $report "end of paths"
close $report

# full detail of the worst paths for reading
report_checks -path_delay max -scenes WC -path_group core_clock \
  -group_path_count 10 -endpoint_path_count 1 -fields {fanout slew capacitance} -digits 1 \
  >> $timing_report

if { $reset_assertion } {
  set ::sta_preset_clear_arcs_enabled 1
  group_path -name reset_assertion -from [get_ports rst_n]
  set reset_paths [find_timing_paths -path_delay max -scenes WC -sort_by_slack \
    -group_path_count $path_limit -endpoint_path_count 1 -path_group reset_assertion]

  set report [open $timing_report a]
  puts $report ""
  puts $report "reset assertion, reset net unbuffered"
  puts $report "paths [llength $reset_paths]"
  puts $report ""
  puts $report "slack startpoint endpoint"
  foreach path $reset_paths {
    puts $report [format "%.1f %s %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  puts $report "end of reset paths"
  close $report

  report_checks -path_delay max -scenes WC -path_group reset_assertion \
    -group_path_count 1 -endpoint_path_count 1 -fields {fanout slew capacitance} -digits 1 \
    >> $timing_report
}
