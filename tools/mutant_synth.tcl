# Mutant synthesis with registers kept
#
# Usage: gatesyn mutant_synth.tcl TOP LIST NETLIST STAGES

lassign $argv top file_list netlist stages

# Read the cells, then the macros
read_liberty $::env(SYN_CELL_LIBS)
read_liberty $::env(SYN_MACRO_LIBS)

# Read the flattened file list
# Only plain source paths are taken. A define or include folder would need the
# handling of synth.tcl, so it stops the run rather than being dropped.
set sources {}
set channel [open $file_list]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq ""} {
    continue
  }
  if {[string index $line 0] in {+ -}} {
    error "mutant_synth.tcl: $file_list: cannot take '$line'"
  }
  lappend sources $line
}
close $channel
puts "mutant synthesis $top: [llength $sources] source files, registers kept"

# Keep every register of the source, twins and constants included
set_keep_registers
set_register_policy keep
read_rtl -top $top -ignore_assertions {*}$sources

# Keep register polarity for the checker
set_design_rules -same_polarity
set_reset_inputs $::env(SYN_RESET)
set_thread_count $::env(SYN_THREADS)

# Synthesize with stages, write the netlist
synthesize -stages $stages
write_netlist $netlist
