# Synthesis constraints

source [file join [file dirname [info script]] chd.sdc]

# Leave the recovery and removal of rst_n to the layout. Until placement the
# reset is one unbuffered net from the port to every clear pin, so a figure for
# it here would not be that of the layout, which builds its buffer tree and then
# times and repairs both checks at each corner. Its paths into data pins and
# outputs stay timed.
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port -to [all_registers -async_pins]
}
