# Clock and port constraints at 575 MHz

set clock_period 1739
set port_share 0.2

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports leave a fifth of the period outside the block
set reset_port [get_ports -quiet rst_n]
set data_inputs [delete_from_list [all_inputs] [concat [get_ports clk] $reset_port]]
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

# Time the release of rst_n from the same register clock, with no exception. The
# port is the last flop of the chip's reset synchronizer, a leaf of the same tree,
# so the release follows our own edge by that flop's clock-to-Q and the chip's
# route: at most a fifth of the period, and at least the 30 ps above. These delays
# set the recovery and removal checks at every clear pin, and the setup and hold of
# the registers and outputs that read the reset as data. The raw reset of the chip
# reaches only the synchronizer, in chd_top, which is not laid out, so the one false
# path of the reset belongs to the chip and none is set here. A block without
# a reset port has nothing to time here.
if {[llength $reset_port] > 0} {
  set_input_delay -max [expr {$clock_period * $port_share}] -clock clk -reference_pin $reference_pin $reset_port
  set_input_delay -min $clock_to_q_min -clock clk -reference_pin $reference_pin $reset_port
}
