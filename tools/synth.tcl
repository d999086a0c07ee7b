# Synthesis of the full design

if {[llength $argv] != 1} {
    error "usage: gatesyn tools/synth.tcl OUT_DIR"
}
set out_dir [lindex $argv 0]
file mkdir $out_dir

foreach name {SYNTH_TOP SYNTH_FILELIST SYNTH_ROOT SYNTH_LIBS SYNTH_SDC} {
    if {![info exists env($name)] || $env($name) eq ""} {
        error "synth.tcl: $name is not set"
    }
}
set top $env(SYNTH_TOP)
set root $env(SYNTH_ROOT)

# Read the libraries, the first sets the units
puts "synth: reading [llength $env(SYNTH_LIBS)] libraries"
read_liberty -dont_use $env(SYNTH_DONT_USE) $env(SYNTH_LIBS)

# Read the file list
set sources {}
set includes {}
set list_file [open $env(SYNTH_FILELIST) r]
foreach line [split [read $list_file] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
        continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
        foreach dir [split [string trimright $dirs +] +] {
            lappend includes [file join $root $dir]
        }
    } else {
        lappend sources [file join $root $line]
    }
}
close $list_file
puts "synth: [llength $sources] source files"

set read_options [list -top $top]
foreach dir $includes {
    lappend read_options -include $dir
}
if {[info exists env(SYNTH_DEFINES)]} {
    foreach define $env(SYNTH_DEFINES) {
        lappend read_options -define $define
    }
}
read_rtl {*}$read_options $sources

# Design rules
set_reset_inputs rst
set_design_rules -same_polarity
if {[info exists env(SYNTH_THREADS)] && $env(SYNTH_THREADS) ne ""} {
    set_thread_count $env(SYNTH_THREADS)
}

# Constraints
read_sdc $env(SYNTH_SDC)

# Build
puts "synth: synthesizing $top"
synthesize -stages $out_dir/stages

# Write the netlist and the reports
write_netlist $out_dir/synth.v
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_results > $out_dir/results.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_count 10 > $out_dir/paths.rpt
report_checks -group_path_count 100 -format end > $out_dir/endpoints.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/drv.rpt
puts "synth: netlist and reports in $out_dir"
