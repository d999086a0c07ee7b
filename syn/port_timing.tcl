# Clock tree latency and port paths of a routed layout

foreach name {RESULTS_DIR PLATFORM_DIR ADDITIONAL_LEFS WC_LIB_FILES BC_LIB_FILES} {
    if {![info exists ::env($name)]} {
        error "port_timing.tcl: $name is not set"
    }
}

# Load the final layout at both corners
puts "port timing: loading $::env(RESULTS_DIR)/6_final.odb"
define_corners WC BC
foreach corner {WC BC} {
    foreach lib $::env(${corner}_LIB_FILES) {
        read_liberty -corner $corner $lib
    }
}
read_lef $::env(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
read_lef $::env(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
}
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(RESULTS_DIR)/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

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
