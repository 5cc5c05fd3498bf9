# Port delays of the units from the whole block

# Read one setting from the environment
proc port_setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts "port_delays: $name is not set"
    exit 1
  }
  return $::env($name)
}

set netlist [port_setting PORT_NETLIST]
set block_sdc [port_setting PORT_BLOCK_SDC]
set unit_sdc [port_setting PORT_UNIT_SDC]
set out_dir [port_setting PORT_OUT]
set units [port_setting PORT_UNITS]
set target [port_setting PORT_TARGET]
set period [port_setting PORT_PERIOD]
set setup_margin [port_setting PORT_SETUP_MARGIN]
set hold_margin [port_setting PORT_HOLD_MARGIN]
set corner [port_setting PORT_CORNER]
set ff_minimums [port_setting PORT_FF_MINIMUMS]

# Pick the corner of this run
# The FF run writes its minimum delays to a table, and the SS run takes the
# lower of its own and the table's for every port and writes the constraints.
# Properties such as arrival_min_rise give the worst over every corner of a
# run, so each corner is timed in a run of its own.
switch -- $corner {
  SS {
    set cell_libs [port_setting PORT_CELL_LIBS]
  }
  FF {
    set cell_libs [port_setting PORT_FF_CELL_LIBS]
  }
  default {
    puts "port_delays: PORT_CORNER is $corner, expected SS or FF"
    exit 1
  }
}

# Block budgets, which the ports of the whole block keep
# They are those of the block's constraints. The minimums are the fastest
# clock-to-output delay (DFFHQNx1 at BC, 32 ps) and the longest hold time
# (DFFLQNx3 at WC, 79 ps) of the flip-flops that synthesis may use.
set block_in_max 600
set block_in_min 32
set block_out_max 600
set block_out_min -79
set setup_uncertainty 60
set hold_uncertainty 10

# Values past this are no path
set no_path 1e20

# Read the libraries and the block
puts "port_delays: reading the $corner libraries"
foreach lib [concat $cell_libs [port_setting PORT_MACRO_LIBS]] {
  read_liberty $lib
}
puts "port_delays: reading $netlist"
read_verilog $netlist
puts "port_delays: linking"
link_design lvf_top
puts "port_delays: reading $block_sdc"
read_sdc $block_sdc

# Check that the constraints are the ones this script assumes
if {[get_property [get_clocks clk] period] != $period} {
  puts "port_delays: the block's clock period is not $period ps"
  exit 1
}

# Time the block
# A slack query comes first, because an arrival query on a block that has not
# been timed crashes the timer.
puts "port_delays: timing the block at $corner"
set probe [lindex [get_pins -of_objects [lindex [all_registers -edge_triggered] 0]] 0]
get_property $probe slack_max_rise
get_property $probe slack_min_rise

# Number, or empty when there is no path
proc port_timed {value} {
  if {![string is double -strict $value] || abs($value) >= $::no_path} {
    return ""
  }
  return $value
}

# Latest and earliest arrival at a driver pin
proc port_driver_arrival {pin} {
  set late ""
  set early ""
  foreach edge {rise fall} {
    set a [port_timed [get_property $pin arrival_max_$edge]]
    if {$a ne "" && ($late eq "" || $a > $late)} {
      set late $a
    }
    set a [port_timed [get_property $pin arrival_min_$edge]]
    if {$a ne "" && ($early eq "" || $a < $early)} {
      set early $a
    }
  }
  return [list $late $early]
}

# Setup and hold required times at a load pin
# The slack and arrival of one edge give its required time. The setup time
# is the earliest of the two edges and the hold time the latest.
proc port_load_required {pin} {
  set setup ""
  set hold ""
  foreach edge {rise fall} {
    set a [port_timed [get_property $pin arrival_max_$edge]]
    set s [port_timed [get_property $pin slack_max_$edge]]
    if {$a ne "" && $s ne ""} {
      set r [expr {$a + $s}]
      if {$setup eq "" || $r < $setup} {
        set setup $r
      }
    }
    set a [port_timed [get_property $pin arrival_min_$edge]]
    set s [port_timed [get_property $pin slack_min_$edge]]
    if {$a ne "" && $s ne ""} {
      set r [expr {$a - $s}]
      if {$hold eq "" || $r > $hold} {
        set hold $r
      }
    }
  }
  return [list $setup $hold]
}

# Leaf pins and block ports on a net and on the nets it joins
# A hierarchical pin of a lower instance leads down to the net of the same
# name inside it. A net that carries the name of a hierarchical pin is that
# instance's own port and leads up to the net outside.
proc port_net_ends {net visited_name} {
  upvar $visited_name visited
  set ends {}
  set name [get_full_name $net]
  if {[info exists visited($name)]} {
    return $ends
  }
  set visited($name) 1

  # Go down through lower instances, collect leaf pins
  foreach pin [get_pins -quiet -of_objects $net] {
    if {[get_property $pin is_hierarchical]} {
      set inner [get_nets -quiet [get_full_name $pin]]
      if {$inner ne ""} {
        lappend ends {*}[port_net_ends $inner visited]
      }
    } else {
      lappend ends [list pin $pin]
    }
  }

  # Go up through the port of the instance the net lies in
  set port_pin [get_pins -quiet $name]
  if {$port_pin ne "" && [get_property $port_pin is_hierarchical]} {
    set outer [get_nets -quiet -of_objects $port_pin]
    if {$outer ne ""} {
      lappend ends {*}[port_net_ends $outer visited]
    }
  }

  # Block ports
  foreach port [get_ports -quiet -of_objects $net] {
    lappend ends [list port $port]
  }
  return $ends
}

# Leaf pins inside an instance on the net behind one of its pins
proc port_inner_pins {hpin prefix} {
  set inner [get_nets -quiet [get_full_name $hpin]]
  if {$inner eq ""} {
    return {}
  }
  array unset visited
  set outer [get_nets -quiet -of_objects $hpin]
  if {$outer ne ""} {
    set visited([get_full_name $outer]) 1
  }
  set pins {}
  foreach end [port_net_ends $inner visited] {
    lassign $end kind object
    if {$kind eq "pin" && [string first $prefix [get_full_name $object]] == 0} {
      lappend pins $object
    }
  }
  return $pins
}

# Worst path from some input loads to some output drivers
#   {delay slack}, or empty when no path stays inside the instance
proc port_feedthrough_path {loads drivers prefix} {
  set ends [find_timing_paths -through $loads -through $drivers -path_delay max \
    -group_path_count 1 -endpoint_path_count 1]
  if {$ends eq ""} {
    return {}
  }
  set end [lindex $ends 0]
  set slack [port_timed [get_property $end slack]]
  foreach load $loads {
    set load_names([get_full_name $load]) 1
  }
  foreach driver $drivers {
    set driver_names([get_full_name $driver]) 1
  }

  # Keep only the part between the input and the output
  set entry ""
  set leave ""
  foreach point [get_property $end points] {
    set name [get_full_name [get_property $point pin]]
    if {$entry eq "" && [info exists load_names($name)]} {
      set entry [get_property $point arrival]
    }
    if {$entry ne ""} {
      if {[string first $prefix $name] != 0} {
        return {}
      }
      if {[info exists driver_names($name)]} {
        set leave [get_property $point arrival]
        break
      }
    }
  }
  if {$entry eq "" || $leave eq "" || $slack eq ""} {
    return {}
  }
  return [list [expr {$leave - $entry}] $slack]
}

# Input and output ports joined by logic without a register
#   {input output delay slack}, by port name
proc port_feedthroughs {instance} {
  set prefix "[get_full_name $instance]/"
  array unset load_names
  array unset load_pins
  array unset driver_pins
  foreach hpin [get_pins -quiet $prefix*] {
    set bit [string range [get_full_name $hpin] [string length $prefix] end]
    if {$bit eq "clk"} {
      continue
    }
    regsub {\[[0-9]+\]$} $bit "" name
    set direction [get_property $hpin direction]
    foreach pin [port_inner_pins $hpin $prefix] {
      set pin_direction [get_property $pin direction]
      if {$direction eq "input" && $pin_direction eq "input"} {
        lappend load_pins($name) $pin
        set load_names($pin) $name
      } elseif {$direction eq "output" && $pin_direction eq "output"} {
        lappend driver_pins($name) $pin
      }
    }
  }
  if {[array size load_pins] == 0 || [array size driver_pins] == 0} {
    return {}
  }

  # Pair the ports by the input loads in each output's cone, then time each pair
  # Pins are looked up by their handle, as a name lookup of every pin in the
  # cones takes minutes on the larger units.
  set reached [dict create]
  foreach out_name [lsort [array names driver_pins]] {
    foreach pin [get_fanin -to $driver_pins($out_name) -flat -trace_arcs timing] {
      if {[info exists load_names($pin)]} {
        dict set reached [list $load_names($pin) $out_name] 1
      }
    }
  }
  set pairs {}
  foreach key [lsort [dict keys $reached]] {
    lassign $key in_name out_name
    set path [port_feedthrough_path $load_pins($in_name) $driver_pins($out_name) $prefix]
    if {$path ne ""} {
      lappend pairs [concat $key $path]
    } else {
      puts "port_delays: through $in_name to $out_name, no timed path inside the unit"
    }
  }
  return $pairs
}

# Format a delay in picoseconds
proc port_ps {value} {
  return [format "%.0f" $value]
}

# Delays of one unit instance, one list entry a port bit
#   {name direction max min source}
proc port_unit_delays {instance} {
  set rows {}
  set prefix "[get_full_name $instance]/"
  foreach hpin [get_pins -quiet $prefix*] {
    set bit [string range [get_full_name $hpin] [string length $prefix] end]
    set direction [get_property $hpin direction]
    if {$bit eq "clk"} {
      continue
    }

    # Ends on the far side of the boundary
    array unset visited
    set inner [get_nets -quiet [get_full_name $hpin]]
    if {$inner ne ""} {
      set visited([get_full_name $inner]) 1
    }
    set outer [get_nets -quiet -of_objects $hpin]
    set ends {}
    if {$outer ne ""} {
      set ends [port_net_ends $outer visited]
    }

    set late ""
    set early ""
    set source ""
    if {$direction eq "input"} {
      # The driver of the net, or a block input
      foreach end $ends {
        lassign $end kind object
        if {$kind eq "port"} {
          if {[get_property $object direction] ne "input"} {
            continue
          }
          lassign [list $::block_in_max $::block_in_min] a_late a_early
          set source block
        } else {
          if {[get_property $object direction] ne "output"} {
            continue
          }
          lassign [port_driver_arrival $object] a_late a_early
          set source path
        }
        if {$a_late ne ""} {
          set late $a_late
        }
        if {$a_early ne ""} {
          set early $a_early
        }
      }
    } else {
      # Every load on the far side, and block outputs
      foreach end $ends {
        lassign $end kind object
        if {$kind eq "port"} {
          if {[get_property $object direction] ne "output"} {
            continue
          }
          set d_late $::block_out_max
          set d_early $::block_out_min
          if {$source eq ""} {
            set source block
          }
        } else {
          if {[get_property $object direction] ne "input"} {
            continue
          }
          lassign [port_load_required $object] r_setup r_hold
          set d_late ""
          set d_early ""
          if {$r_setup ne ""} {
            set d_late [expr {$::period - $::setup_uncertainty - $r_setup}]
          }
          if {$r_hold ne ""} {
            set d_early [expr {$::hold_uncertainty - $r_hold}]
          }
          if {$d_late ne "" || $d_early ne ""} {
            set source path
          }
        }
        if {$d_late ne "" && ($late eq "" || $d_late > $late)} {
          set late $d_late
        }
        if {$d_early ne "" && ($early eq "" || $d_early < $early)} {
          set early $d_early
        }
      }
    }
    lappend rows [list $bit $direction $late $early $source]
  }
  return $rows
}

# Merge the bits of each port, worst case of each side
proc port_merge {rows} {
  set order {}
  foreach row $rows {
    lassign $row bit direction late early source
    regsub {\[[0-9]+\]$} $bit "" name
    if {![info exists seen($name)]} {
      set seen($name) [list $direction "" "" ""]
      lappend order $name
    }
    lassign $seen($name) d m_late m_early m_source
    if {$late ne "" && ($m_late eq "" || $late > $m_late)} {
      set m_late $late
    }
    if {$early ne "" && ($m_early eq "" || $early < $m_early)} {
      set m_early $early
    }
    if {$source eq "path" || $m_source eq ""} {
      set m_source $source
    }
    set seen($name) [list $d $m_late $m_early $m_source]
  }
  set merged {}
  foreach name $order {
    lappend merged [concat [list $name] $seen($name)]
  }
  return $merged
}

# Write the minimum delays of one unit to the FF table
#   unit, port, direction and minimum before margin, "-" where there is none
proc port_write_minimums {module instance channel} {
  puts "port_delays: $module: timing the ports of [get_full_name $instance] at FF"
  set count 0
  set paths 0
  foreach port [port_merge [port_unit_delays $instance]] {
    lassign $port name direction late early source
    if {$source eq "path"} {
      incr paths
    }
    if {$early eq ""} {
      set early "-"
    }
    puts $channel [join [list $module $name $direction $early] "\t"]
    incr count
  }
  puts "port_delays: $module: $count ports, $paths from paths"
  return $paths
}

# Read the FF table
proc port_read_minimums {file} {
  if {[catch {open $file} channel]} {
    puts "port_delays: cannot read the FF minimum delays: $channel"
    exit 1
  }
  set minimums [dict create]
  while {[gets $channel line] >= 0} {
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    set fields [split $line "\t"]
    lassign $fields module name direction early
    if {[llength $fields] != 4 || ($early ne "-" && ![string is double -strict $early])} {
      puts "port_delays: $file: cannot read: $line"
      exit 1
    }
    if {$early eq "-"} {
      set early ""
    }
    dict set minimums [list $module $name] [list $direction $early]
  }
  close $channel
  return $minimums
}

# Take the lower minimum of SS and FF for every port
# The lower value is the harder one for an input's earliest arrival and for
# an output's hold need alike. The log counts a difference only above 0.5 ps,
# half a written step, as paths of the RAM macros time alike at both corners.
proc port_earliest {module ports} {
  set merged {}
  set timed 0
  set from_ff 0
  set later_at_ff {}
  foreach port $ports {
    lassign $port name direction late early source
    set key [list $module $name]
    if {![dict exists $::ff_table $key]} {
      puts "port_delays: $module: $name is not in the FF minimum delays"
      exit 1
    }
    lassign [dict get $::ff_table $key] ff_direction ff_early
    if {$ff_direction ne $direction} {
      puts "port_delays: $module: $name is an $direction at SS and an $ff_direction at FF"
      exit 1
    }
    if {$source eq "path" && $ff_early ne ""} {
      incr timed
      if {$early eq "" || $ff_early < $early - 0.5} {
        incr from_ff
      } elseif {$ff_early > $early + 0.5} {
        lappend later_at_ff $name
      }
      if {$early eq "" || $ff_early < $early} {
        set early $ff_early
      }
    }
    lappend merged [list $name $direction $late $early $source]
  }
  puts "port_delays: $module: $from_ff of $timed minimum delays lower at FF than at SS by over 0.5 ps"
  if {$later_at_ff ne ""} {
    puts "port_delays: $module: FF is looser than SS by over 0.5 ps on\
      [llength $later_at_ff] minimum delays, which keep the SS value: [join $later_at_ff {, }]"
  }
  return $merged
}

# Write one unit's constraints
proc port_write_unit {module instance file} {
  puts "port_delays: $module: timing the ports of [get_full_name $instance]"
  set ports [port_earliest $module [port_merge [port_unit_delays $instance]]]
  puts "port_delays: $module: looking for paths through the unit"
  set through [dict create]
  foreach pair [port_feedthroughs $instance] {
    lassign $pair in_name out_name delay slack
    dict set through [list $in_name $out_name] [list $delay $slack]
  }

  # Find the ports whose paths through the unit come from paths at both ends
  set halved [dict create]
  foreach port $ports {
    set source_of([lindex $port 0]) [lindex $port 4]
  }
  dict for {key timing} $through {
    lassign $key in_name out_name
    if {$source_of($in_name) eq "path" && $source_of($out_name) eq "path"} {
      dict set halved $in_name 1
      dict set halved $out_name 1
    }
  }

  # Delays of each port, margins added
  set counts [dict create path 0 block 0 none 0]
  set delays [dict create]
  foreach port $ports {
    lassign $port name direction late early source
    set notes {}
    set setup_margin $::setup_margin
    set hold_margin $::hold_margin
    if {[dict exists $halved $name]} {
      set setup_margin [expr {$setup_margin / 2.0}]
      set hold_margin [expr {$hold_margin / 2.0}]
    }
    if {$direction eq "input"} {
      lassign [list $::block_in_max $::block_in_min] uniform_late uniform_early
    } else {
      lassign [list $::block_out_max $::block_out_min] uniform_late uniform_early
    }
    set kind $source
    if {$source eq "" || ($late eq "" && $early eq "")} {
      set kind none
      lassign [list $uniform_late $uniform_early] late early
      lappend notes "$name has no timed path in the block, so it keeps the uniform budget"
    } elseif {$source eq "block"} {
      lassign [list $uniform_late $uniform_early] late early
    } else {
      if {$late eq ""} {
        set late $uniform_late
        lappend notes "$name has no setup path in the block, so its maximum is the uniform budget"
      } else {
        set late [expr {$late + $setup_margin}]
      }
      if {$early eq ""} {
        set early $uniform_early
        lappend notes "$name has no hold path in the block, so its minimum is the uniform budget"
      } else {
        set early [expr {$early - $hold_margin}]
      }
    }
    dict incr counts $kind
    dict set delays $name [list $direction $late $early $notes]
  }

  # Fit each path through the unit into the period
  # The two ends come from the worst bit and path of each port, which need not
  # be on this path, so their sum can exceed what the block gives the path.
  # Take the excess off both ends, down to leaving the path its delay in the
  # block and one margin, but never below the block's own budget for this path
  # plus one margin.
  set period_left [expr {$::period - $::setup_uncertainty}]
  set order {}
  dict for {key timing} $through {
    lappend order [list $key {*}$timing]
  }
  set lines {}
  foreach entry [lsort -real -index 2 $order] {
    lassign $entry key delay slack
    lassign $key in_name out_name
    set in_late [lindex [dict get $delays $in_name] 1]
    set out_late [lindex [dict get $delays $out_name] 1]
    set line "# through $in_name to $out_name, [port_ps $delay] ps, slack [port_ps $slack] ps"
    set log "through $in_name to $out_name, [port_ps $delay] ps in the block,\
      slack [port_ps $slack] ps"
    if {$source_of($in_name) ne "path" || $source_of($out_name) ne "path"} {
      append line ", one end at the block's edge, delays kept"
      append log ", one end at the block's edge"
    } else {
      set fit [expr {$period_left - $delay - $::setup_margin}]
      set floor [expr {$period_left - $delay - $slack + $::setup_margin}]
      set sum [expr {$in_late + $out_late}]
      if {$sum > $fit} {
        set excess [expr {$sum - max($fit, $floor)}]
        if {$excess > 0} {
          dict set delays $in_name [lreplace [dict get $delays $in_name] 1 1 \
            [expr {$in_late - $excess / 2.0}]]
          dict set delays $out_name [lreplace [dict get $delays $out_name] 1 1 \
            [expr {$out_late - $excess / 2.0}]]
          append line ", ends cut by [port_ps $excess] ps"
          append log ", ends cut by [port_ps $excess] ps"
        }
      }
      if {$slack < $::setup_margin} {
        append log ", less than one margin"
      }
    }
    lappend lines $line
    puts "port_delays: $module: $log"
  }

  # Write the file
  set channel [open $file w]
  puts $channel "# Generated by make $::target from the whole block's synthesis, do not edit"
  puts $channel ""
  puts $channel "# $module, placed in the block as [get_full_name $instance]"
  puts $channel "# Maximum delays come from the SS timing of the block's synthesis with its"
  puts $channel "# units kept. Minimum delays are the earliest over its SS and FF timing, so"
  puts $channel "# they hold at both corners."
  puts $channel "# Maximum delays carry $::setup_margin ps and minimum delays $::hold_margin ps"
  puts $channel "# of margin for the wires that synthesis does not see."
  puts $channel ""
  set in [open $::unit_sdc]
  puts $channel [string trim [read $in]]
  close $in

  if {$lines ne ""} {
    puts $channel ""
    puts $channel "# Paths through the unit without a register"
    puts $channel "# Both ends of such a path carry half of each margin, so the path carries"
    puts $channel "# one margin as a path between registers does. Where the ends still leave"
    puts $channel "# the path less than its delay in the block and one margin, both are cut."
    puts $channel "# Delay and slack are the worst of the whole block's synthesis."
    foreach line $lines {
      puts $channel $line
    }
  }

  foreach direction {input output} {
    puts $channel ""
    if {$direction eq "input"} {
      puts $channel "# Input delays"
    } else {
      puts $channel "# Output delays"
    }
    dict for {name delay} $delays {
      lassign $delay d late early notes
      if {$d ne $direction} {
        continue
      }
      foreach note $notes {
        puts $channel "# $note"
      }
      set object "\[get_ports {$name}\]"
      puts $channel "set_${d}_delay -max [port_ps $late] -clock clk -reference_pin \$reference $object"
      puts $channel "set_${d}_delay -min [port_ps $early] -clock clk -reference_pin \$reference $object"
    }
  }
  close $channel
  puts "port_delays: $module: [llength $ports] ports, [dict get $counts path] from paths,\
    [dict get $counts block] at the block's edge, [dict get $counts none] without a path,\
    [dict size $halved] with half margins"
  return [dict get $counts path]
}

# Read the FF minimum delays, or start their table
if {$corner eq "SS"} {
  if {[file exists $ff_minimums] && [file mtime $ff_minimums] < [file mtime $netlist]} {
    puts "port_delays: $ff_minimums is older than $netlist"
    exit 1
  }
  set ff_table [port_read_minimums $ff_minimums]
} else {
  set ff_channel [open $ff_minimums.part w]
  puts $ff_channel "# Minimum delays at FF before margins, from make $target"
}

# Each unit by the module it holds
set failed 0
foreach module $units {
  set found {}
  foreach cell [get_cells -hierarchical -quiet -filter "is_hierarchical == 1" *] {
    set ref [get_property $cell ref_name]
    if {$ref eq $module || [string match "${module}\$*" $ref] || [string match "${module}__*" $ref]} {
      lappend found $cell
    }
  }
  if {[llength $found] != 1} {
    puts "port_delays: $module: [llength $found] instances in the block, expected one"
    set failed 1
    continue
  }
  if {$corner eq "SS"} {
    set paths [port_write_unit $module [lindex $found 0] $out_dir/$module.sdc]
  } else {
    set paths [port_write_minimums $module [lindex $found 0] $ff_channel]
  }
  if {$paths == 0} {
    puts "port_delays: $module: no port has a timed path"
    set failed 1
  }
}

# Keep the FF table only when every unit was timed
if {$corner eq "FF"} {
  close $ff_channel
  if {!$failed} {
    file rename -force $ff_minimums.part $ff_minimums
  }
}
exit $failed
