# Figures of a routed unit

# Read one setting from the environment
proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "pnr_report.tcl: $name is not set"
  }
  return $::env($name)
}

set results [setting PNR_RESULTS]
set out [setting PNR_FIGURES]
set stage [setting PNR_STAGE]
set corners {WC BC}

# Read the libraries of both corners and the routed design
define_corners {*}$corners
foreach corner $corners {
  foreach file [setting PNR_${corner}_LIBS] {
    read_liberty -corner $corner $file
  }
}
# Take the extracted parasitics of the final design, or estimate them from
# the routed design where extraction refused a layout with faults
if {$stage eq "final"} {
  read_db $results/6_final.odb
  read_sdc $results/6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $results/6_final.spef
} else {
  read_db $results/5_route.odb
  read_sdc $results/5_route.sdc
  set_propagated_clock [all_clocks]
  source [setting PNR_SET_RC]
  estimate_parasitics -global_routing
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set lines [list [list parasitics [expr {$stage eq "final" ? "extracted" : "estimated"}]]]

# Count the cells, macros and their area
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master isEndCap]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
lappend lines [list cells $cells] [list macros $macros] [list area_um2 [format %.1f $area]]

# Count the signal nets and those that have wires
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
lappend lines [list signal_nets $signal_nets] [list routed_nets $routed_nets]
lappend lines [list wiring_faults [check_wiring]]

# Time both corners, in picoseconds
foreach corner $corners {
  set scene [sta::find_scene $corner]
  foreach {check side} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $side] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $side] * 1e12}]
    lappend lines [list ${check}_ws_$corner [format %.1f $worst]]
    lappend lines [list ${check}_tns_$corner [format %.1f $total]]
  }
}

# Write the figures
set channel [open $out w]
foreach line $lines {
  puts $channel [join $line "\t"]
}
close $channel
puts "pnr report: [llength $lines] figures in $out"
