# Post-route sign-off figures

set results $::env(RESULTS)

# Load both corners with the extracted wires
define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# Count signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted: [$net getName]"
  }
}

# Count router DRC violations left in the final report
set drc 0
set drc_file $::env(REPORTS)/5_route_drc.rpt
if {![file exists $drc_file]} {
  error "no router DRC report $drc_file"
}
set channel [open $drc_file r]
foreach line [split [read $channel] \n] {
  if {[string match "*violation type*" $line]} {
    incr drc
  }
}
close $channel

# Count logic cells and their area, without taps, fillers and decaps
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP}
      || [string match {TAPCELL*} [$master getName]]
      || [string match {FILLER*} [$master getName]]
      || [string match {DECAP*} [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}

# Count ports that lack a minimum or a maximum delay. write_sdc gives one
# line per port and kind, without -min and -max where both are equal.
set sdc_copy [file join [pwd] signoff.sdc]
write_sdc $sdc_copy
set channel [open $sdc_copy r]
set delays [dict create]
foreach line [split [read $channel] \n] {
  if {![regexp {^set_(input|output)_delay\s} $line -> kind]} {
    continue
  }
  set bounds {}
  if {![regexp {\s-min\s} $line] && ![regexp {\s-max\s} $line]} {
    set bounds {min max}
  }
  if {[regexp {\s-min\s} $line]} {
    lappend bounds min
  }
  if {[regexp {\s-max\s} $line]} {
    lappend bounds max
  }
  if {![regexp {\[get_ports \{([^\}]+)\}\]} $line -> names]
      && ![regexp {\[get_ports ([^\s\]\{]+)\]} $line -> names]} {
    error "unparsed delay line in $sdc_copy: $line"
  }
  foreach name $names {
    foreach bound $bounds {
      dict set delays $kind,$name,$bound 1
    }
  }
}
close $channel
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set ports 0
set port_misses 0
foreach bterm [$block getBTerms] {
  if {[$bterm getSigType] in {POWER GROUND}} {
    continue
  }
  set name [$bterm getName]
  if {$name in $clock_ports} {
    continue
  }
  set kind [expr {[$bterm getIoType] eq "INPUT" ? "input" : "output"}]
  incr ports
  foreach bound {min max} {
    if {![dict exists $delays $kind,$name,$bound]} {
      incr port_misses
      puts "no $bound $kind delay: $name"
    }
  }
}

# Slacks by corner
set figures [dict create \
  design $::env(DESIGN_NAME) \
  instances [llength [$block getInsts]] \
  cells $cells \
  macros $macros \
  area [format %.1f $area] \
  ports $ports \
  port_delay_misses $port_misses \
  unrouted_nets $unrouted \
  drc_count $drc \
  wc_setup [worst_slack -max -corner WC] \
  wc_hold [worst_slack -min -corner WC] \
  bc_setup [worst_slack -max -corner BC] \
  bc_hold [worst_slack -min -corner BC] \
  wc_setup_tns [total_negative_slack -max -corner WC] \
  wc_hold_tns [total_negative_slack -min -corner WC] \
  bc_setup_tns [total_negative_slack -max -corner BC] \
  bc_hold_tns [total_negative_slack -min -corner BC]]

set channel [open signoff.json w]
set items {}
dict for {key value} $figures {
  if {[string is double -strict $value]} {
    lappend items "\"$key\": $value"
  } else {
    lappend items "\"$key\": \"$value\""
  }
}
puts $channel "{[join $items {, }]}"
close $channel

# Worst paths by corner, for the record
report_checks -path_delay max -corner WC -group_path_count 5 -format end > signoff.rpt
report_checks -path_delay min -corner BC -group_path_count 5 -format end >> signoff.rpt
report_checks -path_delay max -corner WC -fields {fanout} >> signoff.rpt
report_checks -path_delay min -corner BC >> signoff.rpt
puts "signoff: $figures"
