# Clock and port constraints at 575 MHz

set clock_period 1739
set port_share 0.2

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports leave a fifth of the period outside the block
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max [expr {$clock_period * $port_share}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max [expr {$clock_period * $port_share}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]

# The reset reaches only asynchronous pins and is released by the synchronizer,
# so its timing is checked as recovery at layout, not as a data path here
set_input_delay -max [expr {$clock_period * $port_share}] -clock clk [get_ports rst_n]
set_input_delay -min 0 -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
