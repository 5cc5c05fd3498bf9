# Lavenham-FE layout constraints

# Clock, 333 MHz
# Numbers are in picoseconds, the unit of the ASAP7 cell libraries.
create_clock -name clk -period 3000 [get_ports clk]

# Margin for jitter
# The clock tree is built and timed in layout, so the skew is not in it.
set_clock_uncertainty -setup 60 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Find the flip-flop clock pin that stands for the peers' registers
# The peers hang on the same tree as this unit, so port delays count from the
# clock's arrival at one of its flip-flops, in each corner. Counted from the
# root, inputs would launch hundreds of picoseconds before the leaves of a
# large unit capture them.
set reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_macro]} {
    set reference $pin
    break
  }
}

# Input delays
# The peers launch from their own registers on clk. The latest input leaves
# a fifth of the period to their clock-to-output delay and the wire. The
# earliest arrives after the fastest clock-to-output delay of the flip-flops
# that synthesis may use, 32 ps (DFFHQNx1 at BC), with no credit for the wire.
set_input_delay -max 600 -clock clk -reference_pin $reference $data_inputs
set_input_delay -min 32 -clock clk -reference_pin $reference $data_inputs

# Output delays
# The peers capture in their own registers on clk. The latest output leaves a
# fifth of the period to the wire and their setup time. The earliest must
# still cover the longest hold time of those flip-flops, 79 ps (DFFLQNx3 at
# WC), with no credit for the wire.
set_output_delay -max 600 -clock clk -reference_pin $reference $data_outputs
set_output_delay -min -79 -clock clk -reference_pin $reference $data_outputs

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 $data_outputs
