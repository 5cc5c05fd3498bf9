# Clock, 333 MHz
# Numbers are in picoseconds, the unit of the ASAP7 cell libraries.
create_clock -name clk -period 3000 [get_ports clk]

# Margin for jitter
# The clock tree is built and timed in layout, so the skew is not in it.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Find the flip-flop clock pin that stands for the peers' registers
# The peers hang on the same tree as this unit, so port delays count from the
# clock's arrival at one of its flip-flops, in each corner.
set reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_macro]} {
    set reference $pin
    break
  }
}
