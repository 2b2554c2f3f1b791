# 384 MHz, times in picoseconds
set clk_period 2604
set input_max 780
set input_min 60
set output_max 780
set output_min 0

create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock core_clock -max $input_max $data_inputs
set_input_delay -clock core_clock -min $input_min $data_inputs
set_output_delay -clock core_clock -max $output_max [all_outputs]
set_output_delay -clock core_clock -min $output_min [all_outputs]

# rst_n is asynchronous and passes a two-flop synchronizer before any logic
set_input_delay -clock core_clock -max $input_max [get_ports rst_n]
set_input_delay -clock core_clock -min $input_min [get_ports rst_n]
set_false_path -from [get_ports rst_n]
