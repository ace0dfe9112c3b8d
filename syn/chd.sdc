# Clock and port constraints at 575 MHz

set clock_period 1739
set port_share 0.2

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports leave a fifth of the period outside the block
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {$clock_period * $port_share}] -clock clk $data_inputs

# Count the earliest input change from this unit's own register clock. Every
# unit hangs on one balanced tree in the chip, so the neighbour's register
# launches with ours and its data follows by at least the fast-corner
# clock-to-Q of the smallest flip-flop (32 ps). Counting from the clock port
# instead gave hold misses as large as the whole clock tree insertion.
set clock_to_q_min 30
set clock_pin_names {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pin_names [get_full_name $pin]
}
set reference_pin [get_pins [lindex [lsort $clock_pin_names] 0]]
set_input_delay -min $clock_to_q_min -clock clk -reference_pin $reference_pin $data_inputs

set_output_delay -max [expr {$clock_period * $port_share}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The reset reaches only asynchronous pins and is released by the synchronizer,
# so its timing is checked as recovery at layout, not as a data path here
set_input_delay -max [expr {$clock_period * $port_share}] -clock clk [get_ports rst_n]
set_input_delay -min 0 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
