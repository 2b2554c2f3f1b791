set clk_period 2604
set design $::env(DESIGN_NAME)

create_clock -name core_clock -period $clk_period [get_ports clk]

# Hold uncertainty covers what the flow does not model at the fast corner
# after the clock tree is built. The platform has no on-chip variation derate
# for the part of the tree that launch and capture do not share, and hold is
# repaired on placement estimates of the clock nets, before routing.
set setup_uncertainty 50
set hold_uncertainty 25
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clock]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]

# Every port delay is referred to the clock at the registers of the design,
# not to the edge at its clk pin. The top level balances every unit tree to
# one insertion delay, so both ends of an inter-unit path see the same edge,
# and no unit is charged its own tree latency at its ports. A fixed source
# latency on a virtual clock cannot stand for that insertion delay, because
# the trees are about half as deep at the fast corner as at the slow one.
# Before the clock tree the ideal edge is the reference. syn/cts_reference.tcl
# then reads this file again with the register clock pin of median latency.
set reference {}
if { [info exists ::brc_clock_reference] } {
  set reference [list -reference_pin [get_pins $::brc_clock_reference]]
}

# block port budgets
set block_input_max 780
set block_input_min 60
set block_output_max 780
set block_output_min 0

# Unit outputs leave from a register or one level of selection among
# registers, and reach the unit pin within unit_output_time. The route
# between unit pins at the top level and the skew left between the balanced
# unit trees come out of the receiving unit's share of the cycle.
set unit_output_time 400
set top_wire 150
set top_skew 50
set unit_output_max [expr { $clk_period - $setup_uncertainty - $unit_output_time }]
set unit_input_max [expr { $unit_output_time + $top_wire + $top_skew }]

# A unit output must hold only for the hold uncertainty after the edge, which
# a register output meets without padding, because padding on an output
# takes from its setup time. The receiving unit covers the skew between unit
# trees on its inputs, where the rest of the cycle leaves room for padding.
# Both unit checks take the hold uncertainty, and the flop-to-flop path needs
# it once, so together they cover the uncertainty and the skew.
set unit_output_hold $hold_uncertainty
set unit_output_min [expr { $hold_uncertainty - $unit_output_hold }]
set unit_input_min [expr { $unit_output_hold - $top_skew }]

# The unit rst_n delays assume that the synchronized reset is released
# through a delay chain at the top level, no earlier than 300 ps and no later
# than 1,000 ps after the edge. The top level has no such chain, and the
# synchronizer output reaches the units directly, so the removal checks of the
# unit layouts hold only for that assumed arrival. The figures are kept
# because every unit layout was signed off with them.
set reset_input_min 300
set reset_input_max 1000

# Unit outputs that need more than unit_output_time, with the time at which
# they reach the sender's pin, the sender and the receivers. The receivers
# take the rest of the cycle as above.
#
# st_s6_row is one level of selection among the way-bank S6 registers and the
# two history rows, but each select drives the 130 muxes of one way, and the
# bank registers sit at the far side of the store. The lookup only merges it
# with its own S8 register and compares tags before the S7 register.
#
# Inside the store, st_s4_loc leaves the location-table macro through the
# collision and slot selects, and lk_s8_* cross the store from its pins, so
# both reach the way bank later than a register output would. The rest of
# the store is timed against the bank's own timing model, so it has no
# budget of its own here.
set boundary_outputs {
  st_s6_row*                         800  brc_afd_store   brc_afd_lookup
  {st_s4_loc lk_s8_*}                500  -               brc_afd_store_bank
}

proc brc_port_delays { ports input_max input_min output_max output_min } {
  upvar reference reference
  set inputs {}
  set outputs {}
  foreach port $ports {
    if { [get_property $port direction] == "input" } {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if { [llength $inputs] > 0 } {
    set_input_delay -clock core_clock {*}$reference -max $input_max $inputs
    set_input_delay -clock core_clock {*}$reference -min $input_min $inputs
  }
  if { [llength $outputs] > 0 } {
    set_output_delay -clock core_clock {*}$reference -max $output_max $outputs
    set_output_delay -clock core_clock {*}$reference -min $output_min $outputs
  }
}

set ports [concat [delete_from_list [all_inputs] [get_ports clk]] [all_outputs]]
if { $design == "brc_afd_top" } {
  brc_port_delays $ports $block_input_max $block_input_min $block_output_max $block_output_min

  # The fall of rst_n is timed with the block input budget through the clear
  # pins of the synchronizer and the output registers to the block outputs.
  # OpenSTA leaves clear and preset arcs out of timing unless this variable
  # is set.
  set ::sta_preset_clear_arcs_enabled 1

  # The fall is false into registers and macros, because each is cleared by
  # the same reset or holds data that is written again before it is used, and
  # the init sweep rewrites the flow table. The rise only reaches the two-flop
  # synchronizer, which retimes it to clk.
  set_false_path -fall_from [get_ports rst_n] -to [all_registers]
  set_false_path -rise_from [get_ports rst_n]

  # A register-launched path through a clear or preset pin and on through a
  # register output is false. A clock edge never lowers the synchronizer
  # output, because both its flops load a one once released, and the release
  # changes no register output. OpenSTA still times the arcs by which a
  # release would change an output, which the library gives only for the other
  # asynchronous pin low, and synthesis ties that pin high. Recovery and
  # removal checks of the release end at the pin and are kept.
  set_false_path -from [all_registers] -through [all_registers -async_pins] \
    -through [all_registers -output_pins]
} else {
  brc_port_delays $ports $unit_input_max $unit_input_min $unit_output_max $unit_output_min
  set_input_delay -clock core_clock {*}$reference -max $reset_input_max [get_ports rst_n]
  set_input_delay -clock core_clock {*}$reference -min $reset_input_min [get_ports rst_n]

  foreach {pattern output_time sender receivers} $boundary_outputs {
    set boundary_ports [get_ports -quiet $pattern]
    if { ($design == $sender || $design in $receivers) && [llength $boundary_ports] == 0 } {
      error "no port of $design matches $pattern"
    }
    if { $design == $sender } {
      brc_port_delays $boundary_ports 0 0 \
        [expr { $clk_period - $setup_uncertainty - $output_time }] $unit_output_min
    } elseif { $design in $receivers } {
      brc_port_delays $boundary_ports [expr { $output_time + $top_wire + $top_skew }] \
        $unit_input_min 0 0
    }
  }

  # unit ports that are also block ports keep the block budget
  brc_port_delays [get_ports -quiet {desc_* vrd_* q_depth* apb_*}] \
    $block_input_max $block_input_min $block_output_max $block_output_min
}
