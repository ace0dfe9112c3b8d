# RAM hold slack on the global route estimate

source [file join [file dirname [info script]] ram_hold.tcl]
report_ram_hold $::env(REPORTS_DIR)/5_1_ram_hold.rpt
