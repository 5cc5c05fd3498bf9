# Synthesis of one top

# Read one setting from the environment
proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
set file_list [setting SYN_FILES]
set sdc [setting SYN_SDC]
set threads [setting SYN_THREADS]

# Read the cells, then the macros
puts "synth $top: reading libraries"
read_liberty -dont_use [setting SYN_DONT_USE] [setting SYN_CELL_LIBS]
read_liberty [setting SYN_MACRO_LIBS]
read_lef [setting SYN_LEFS]
flow_source [setting SYN_WIRE_RC]

# Read the flattened file list
set sources {}
set includes {}
set defines {}
set channel [open $file_list]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  } elseif {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} {
        lappend includes -include $dir
      }
    }
  } elseif {[string match "+define+*" $line]} {
    foreach define [split [string range $line 8 end] "+"] {
      if {$define ne ""} {
        lappend defines -define $define
      }
    }
  } elseif {[string match "-D*" $line]} {
    lappend defines -define [string range $line 2 end]
  } else {
    lappend sources $line
  }
}
close $channel
puts "synth $top: [llength $sources] source files"

# Set the top's parameters, for a top synthesized at reduced size
set parameters {}
if {[info exists ::env(SYN_PARAMETERS)]} {
  foreach parameter $::env(SYN_PARAMETERS) {
    lappend parameters -parameter $parameter
    puts "synth $top: parameter $parameter"
  }
}

# Keep the named modules as hierarchy with the ports of their text
if {[info exists ::env(SYN_KEEP)] && $::env(SYN_KEEP) ne ""} {
  puts "synth $top: keeping [llength $::env(SYN_KEEP)] modules as hierarchy"
  set_keep_hierarchy -ports {*}$::env(SYN_KEEP)
}

# Keep every register of the source where SYN_REGISTERS is keep
# Registers that synthesis merges leave the proof against the RTL without an
# answer in some units.
if {[info exists ::env(SYN_REGISTERS)] && $::env(SYN_REGISTERS) eq "keep"} {
  puts "synth $top: keeping the registers of the source"
  set_keep_registers
  set_register_policy keep
}
read_rtl -top $top -ignore_assertions {*}$includes {*}$defines {*}$parameters {*}$sources

# Settings
# Registers keep the polarity of the source, so that equivalence checks can
# pair them.
set_design_rules -same_polarity
set_memory_limit [setting SYN_MEMORY_MAX_BITS]
set_reset_inputs [setting SYN_RESET]
set_thread_count $threads

# Constraints, synthesis
read_sdc $sdc
puts "synth $top: synthesizing"
set stage_options {}
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) eq "1"} {
  set stage_options [list -stages $out/stages]
}
synthesize -effort [setting SYN_EFFORT] {*}$stage_options

# Reports
puts "synth $top: writing reports"
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_checks -path_count 1000 -format end > $out/ends.txt
report_checks -path_count 10 > $out/paths.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt

# Paths between kept units. Each entry of SYN_BOUNDARY gives a name, the cells
# where the paths start (an empty list takes every start) and the cells where
# they end, and its worst endpoints go to boundary_NAME.txt.
if {[info exists ::env(SYN_BOUNDARY)] && $::env(SYN_BOUNDARY) ne ""} {
  foreach entry $::env(SYN_BOUNDARY) {
    lassign $entry name starts ends
    set ends_found [get_cells $ends]
    if {[llength $ends_found] == 0} {
      error "synth.tcl: boundary $name names no end cells"
    }
    set from {}
    if {[llength $starts] > 0} {
      set starts_found [get_cells $starts]
      if {[llength $starts_found] == 0} {
        error "synth.tcl: boundary $name names no start cells"
      }
      set from [list -from $starts_found]
    }
    puts "synth $top: boundary $name"
    report_checks {*}$from -to $ends_found -path_count 50 -format end > $out/boundary_$name.txt
  }
}
write_netlist $out/netlist.v

# Write the reference for the equivalence checker
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) eq "1"} {
  puts "synth $top: writing the reference"
  write_reference -findings $out/findings.txt $out/reference.v
}
