# Hold buffers of a routed layout by path

# Load the final layout at both corners
source [file join [file dirname [info script]] load_layout.tcl]
load_final_layout "hold buffers"

# Name the kind of a path's start or end
proc point_kind {point} {
    set name [get_full_name $point]
    if {[llength [get_ports -quiet $name]]} {
        if {$name eq "rst"} {
            return reset
        }
        return port
    }
    set cell [get_property [get_cells -of_objects $point] ref_name]
    if {[string match fake* $cell]} {
        return macro
    }
    return register
}

# Sort each hold buffer by the worst early path through it
set buffers [get_cells hold*]
puts "hold buffers: [llength $buffers] found, timing each"
array set count {}
foreach buffer $buffers {
    set input [get_pins -of_objects $buffer -filter "direction == input"]
    set path [find_timing_paths -through $input -path_delay min]
    if {[llength $path]} {
        set start [point_kind [get_property $path startpoint]]
        set end [point_kind [get_property $path endpoint]]
        set kind "$start to $end"
    } else {
        set kind unconstrained
    }
    incr count($kind)
}

# Print the counts, largest first
set rows {}
foreach kind [array names count] {
    lappend rows [list $count($kind) $kind]
}
foreach row [lsort -integer -decreasing -index 0 $rows] {
    puts [format "hold buffers: %6d  %s" {*}$row]
}
