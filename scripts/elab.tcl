# yosys -c scripts/elab.tcl, with BRC_DEFINES and BRC_STUBS in the environment
yosys -import

set root [file normalize [file dirname [info script]]/..]
set files {}
set list [open $root/rtl/brc_afd.f]
foreach line [split [read $list] "\n"] {
  if {[string match "rtl/*" $line]} {
    lappend files $root/$line
  }
}
close $list
foreach stub $::env(BRC_STUBS) {
  lappend files $stub
}

read_slang --empty-blackboxes --top brc_afd_top -I $root/rtl/include {*}$::env(BRC_DEFINES) {*}$files
hierarchy -check -top brc_afd_top
yosys proc
flatten
opt_clean

# unintended latches, loops, undriven and multiply driven nets
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
stat
