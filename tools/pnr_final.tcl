# Open nets of the routed design, by the router's own wiring check
set opens [check_wiring]
set opens_file [open $::env(REPORTS_DIR)/opens.txt w]
puts $opens_file $opens
close $opens_file
