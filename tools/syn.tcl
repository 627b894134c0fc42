# Block synthesis with gatesyn

# Parse key=value words
array set opt {params {} libs {} threads 4 stages 0 keep {} boxes {} ref 0 ends 0 aim 1}
foreach word $argv {
    set cut [string first = $word]
    if {$cut < 1} {
        error "syn.tcl: expected key=value, got '$word'"
    }
    set opt([string range $word 0 [expr {$cut - 1}]]) [string range $word [expr {$cut + 1}] end]
}
foreach key {top out sdc lists} {
    if {![info exists opt($key)] || $opt($key) eq ""} {
        error "syn.tcl: $key= is required"
    }
}
proc split_commas {text} {
    return [lsearch -all -inline -not -exact [split $text ,] {}]
}

# Expand a file list, with nested -f lists relative to the repository root
proc read_list {path} {
    set files {}
    set channel [open $path r]
    set lines [split [read $channel] \n]
    close $channel
    foreach line $lines {
        set line [string trim [regsub {//.*$|#.*$} $line {}]]
        if {$line eq ""} {
            continue
        }
        if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
            lappend files {*}[read_list $nested]
        } else {
            lappend files $line
        }
    }
    return $files
}

set sources {}
foreach list [split_commas $opt(lists)] {
    foreach file [read_list $list] {
        if {[lsearch -exact $sources $file] < 0} {
            lappend sources $file
        }
    }
}

file mkdir $opt(out)
puts "syn: $opt(top) from [llength $sources] files into $opt(out)"

# Libraries and the cells that layout also bars. The first Liberty file sets
# the time unit, so the standard cells come before the macros.
foreach lib [split_commas $opt(libs)] {
    read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Design
set rtl_args [list -top $opt(top)]
foreach param [split_commas $opt(params)] {
    lappend rtl_args -parameter $param
}
foreach box [split_commas $opt(boxes)] {
    lappend rtl_args -blackbox $box
}
read_rtl {*}$rtl_args {*}$sources

# Build repeated modules once, to bound run time and memory on full-size blocks
set kept [split_commas $opt(keep)]
if {[llength $kept] > 0} {
    set_keep_hierarchy -ports {*}$kept
}

# Keep stored values uninverted for the equivalence check
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $opt(threads)
read_sdc $opt(sdc)

# Aim below the period on blocks that are timed from the netlist alone.
# gatesyn trades for area all the time that its layout estimate leaves, and
# that estimate counts the buffers of high-fanout nets as layout will build
# them, so the netlist's own timing, with those nets unbuffered, misses the
# clock by about the delay of those nets.
if {$opt(aim) < 1} {
    set_layout_estimate -figures [list aim $opt(aim)]
}

# Build
set build_args {}
if {$opt(stages)} {
    lappend build_args -stages $opt(out)/stages
}
puts "syn: synthesizing"
synthesize {*}$build_args

# Write the worst endpoints, then the full path into the worst endpoint of
# every unit. A unit is named by the first two instance levels without
# their indexes, so every PE of the array counts as one unit.
proc report_unit_paths {out count} {
    report_checks -path_count $count -format end -digits 1 > $out/ends.rpt
    set channel [open $out/ends.rpt r]
    set lines [split [read $channel] \n]
    close $channel
    set worst [dict create]
    foreach line $lines {
        if {![regexp {^Endpoint (\S+), slack (\S+)} $line -> pin slack]} {
            continue
        }
        set name [regsub {/[^/]*$} [regsub -all {\[[0-9]+\]} $pin {}] {}]
        set cut [string first / $name]
        if {$cut >= 0} {
            set inner [lrange [split [string range $name [expr {$cut + 1}] end] .] 0 end-1]
            set unit [join [concat [list [string range $name 0 [expr {$cut - 1}]]] [lrange $inner 0 0]] /]
        } else {
            set unit [join [lrange [lrange [split $name .] 0 end-1] 0 1] .]
        }
        if {$unit eq ""} {
            set unit top
        }
        if {![dict exists $worst $unit]} {
            dict set worst $unit $pin
        }
    }
    # Time all of them in one call, since each call times the whole design
    set pins [dict values $worst]
    report_checks -to $pins -path_count [llength $pins] -digits 1 > $out/units.rpt
}

# Reports
puts "syn: writing reports"
report_results > $opt(out)/results.rpt
report_wns -digits 1 > $opt(out)/wns.rpt
report_tns -digits 1 > $opt(out)/tns.rpt
report_checks -path_count 5 -digits 1 > $opt(out)/paths.rpt
report_checks -path_count 50 -format end -digits 1 > $opt(out)/endpoints.rpt
if {$opt(ends) > 0} {
    report_unit_paths $opt(out) $opt(ends)
}
report_estimate -path_count 4 > $opt(out)/estimate.rpt
report_cell_usage -flat > $opt(out)/cells.rpt
report_design_area > $opt(out)/area.rpt
report_memories > $opt(out)/memories.rpt
report_check_types > $opt(out)/drv.rpt
report_self_check > $opt(out)/self_check.rpt

write_netlist $opt(out)/net.v

# Reference for the equivalence check, read from the same sources
if {$opt(ref)} {
    write_reference -findings $opt(out)/ref.findings $opt(out)/ref.v
}
puts "syn: done"
