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

# Block budgets, which the ports of the whole block keep
set block_in_max 600
set block_in_min 50
set block_out_max 600
set block_out_min -30
set setup_uncertainty 60
set hold_uncertainty 10

# Values past this are no path
set no_path 1e20

# Read the libraries and the block
puts "port_delays: reading libraries"
foreach lib [concat [port_setting PORT_CELL_LIBS] [port_setting PORT_MACRO_LIBS]] {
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
puts "port_delays: timing the block"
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

# Write one unit's constraints
proc port_write_unit {module instance file} {
  puts "port_delays: $module: timing the ports of [get_full_name $instance]"
  set ports [port_merge [port_unit_delays $instance]]
  set channel [open $file w]
  puts $channel "# Generated by make $::target from the whole block's synthesis, do not edit"
  puts $channel ""
  puts $channel "# $module, placed in the block as [get_full_name $instance]"
  puts $channel "# Maximum delays carry $::setup_margin ps and minimum delays $::hold_margin ps"
  puts $channel "# of margin for the wires that synthesis does not see."
  puts $channel ""
  set in [open $::unit_sdc]
  puts $channel [string trim [read $in]]
  close $in

  set counts [dict create path 0 block 0 none 0]
  foreach direction {input output} {
    puts $channel ""
    if {$direction eq "input"} {
      puts $channel "# Input delays"
    } else {
      puts $channel "# Output delays"
    }
    foreach port $ports {
      lassign $port name d late early source
      if {$d ne $direction} {
        continue
      }
      set object "\[get_ports {$name}\]"
      if {$source eq "" || ($late eq "" && $early eq "")} {
        dict incr counts none
        if {$d eq "input"} {
          set late $::block_in_max
          set early $::block_in_min
        } else {
          set late $::block_out_max
          set early $::block_out_min
        }
        puts $channel "# $name has no timed path in the block, so it keeps the uniform budget"
      } elseif {$source eq "block"} {
        dict incr counts block
        if {$d eq "input"} {
          set late $::block_in_max
          set early $::block_in_min
        } else {
          set late $::block_out_max
          set early $::block_out_min
        }
      } else {
        dict incr counts path
        if {$late eq ""} {
          set late [expr {$d eq "input" ? $::block_in_max : $::block_out_max}]
          puts $channel "# $name has no setup path in the block, so its maximum is the uniform budget"
        } else {
          set late [expr {$late + $::setup_margin}]
        }
        if {$early eq ""} {
          set early [expr {$d eq "input" ? $::block_in_min : $::block_out_min}]
          puts $channel "# $name has no hold path in the block, so its minimum is the uniform budget"
        } else {
          set early [expr {$early - $::hold_margin}]
        }
      }
      if {$d eq "input"} {
        puts $channel "set_input_delay -max [port_ps $late] -clock clk -reference_pin \$reference $object"
        puts $channel "set_input_delay -min [port_ps $early] -clock clk -reference_pin \$reference $object"
      } else {
        puts $channel "set_output_delay -max [port_ps $late] -clock clk -reference_pin \$reference $object"
        puts $channel "set_output_delay -min [port_ps $early] -clock clk -reference_pin \$reference $object"
      }
    }
  }
  close $channel
  puts "port_delays: $module: [llength $ports] ports, [dict get $counts path] from paths,\
    [dict get $counts block] at the block's edge, [dict get $counts none] without a path"
  return [dict get $counts path]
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
  if {[port_write_unit $module [lindex $found 0] $out_dir/$module.sdc] == 0} {
    puts "port_delays: $module: no port has a timed path"
    set failed 1
  }
}
exit $failed
