# Final layout at both corners

proc load_final_layout {label} {
    foreach name {RESULTS_DIR PLATFORM_DIR ADDITIONAL_LEFS WC_LIB_FILES BC_LIB_FILES} {
        if {![info exists ::env($name)]} {
            error "$label: $name is not set"
        }
    }

    # Read both corners' libraries, the views and the routed layout
    puts "$label: loading $::env(RESULTS_DIR)/6_final.odb"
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
}
