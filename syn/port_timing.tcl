# Clock tree latency and port paths of a routed layout

# Load the final layout at both corners
source [file join [file dirname [info script]] load_layout.tcl]
load_final_layout "port timing"

# Report the tree latency that the port delays stand for
foreach corner {BC WC} {
    puts "port timing: clock tree latency at corner $corner"
    report_clock_latency -corner $corner -digits 1
}

# Report the worst path of each port check
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
puts "port timing: worst input setup path, corner WC"
report_checks -path_delay max -from $inputs -corner WC -format full_clock_expanded -digits 1
puts "port timing: worst output hold path, corner BC"
report_checks -path_delay min -to $outputs -corner BC -format full_clock_expanded -digits 1
puts "port timing: worst output hold path, corner WC"
report_checks -path_delay min -to $outputs -corner WC -digits 1
puts "port timing: worst input hold path, corner BC"
report_checks -path_delay min -from $inputs -corner BC -digits 1
puts "port timing: worst output setup path, corner WC"
report_checks -path_delay max -to $outputs -corner WC -digits 1
