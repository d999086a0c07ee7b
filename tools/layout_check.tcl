# Wiring check of a routed layout

foreach name {RESULTS_DIR PLATFORM_DIR ADDITIONAL_LEFS} {
    if {![info exists ::env($name)]} {
        error "layout_check.tcl: $name is not set"
    }
}

# Load the final layout
read_lef $::env(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef
read_lef $::env(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef $::env(ADDITIONAL_LEFS) {
    read_lef $lef
}
read_db $::env(RESULTS_DIR)/6_final.odb

# Count opens, dead ends and rings
set faults [check_wiring]
puts "layout check: wiring faults $faults"
