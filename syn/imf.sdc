# Imphal-FMCW timing constraints

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# cell libraries, which are read before the RAM macros and so set the units.

# Clock
set clk_period 2083
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Port budgets
# Every input comes from a register of the neighbouring logic, clocked by
# clk_i. Its clock-to-output time and wire take at most in_max and at least
# in_min, which leaves about 70% of the period inside the block.
set in_max 600
set in_min 50

# Every output is captured by a register of the neighbouring logic. Its wire
# and setup time take at most out_max, and it needs no hold time beyond the
# edge, which out_min of zero expresses.
set out_max 600
set out_min 0

# Sort the ports
# The lists cover every port of whichever top is built, so that the same file
# serves the whole design and a single unit.
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# Drive and load the ports
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 $data_outputs

# Time the data ports
foreach port $data_inputs {
  set_input_delay -clock clk_i -max $in_max $port
  set_input_delay -clock clk_i -min $in_min $port
}
foreach port $data_outputs {
  set_output_delay -clock clk_i -max $out_max $port
  set_output_delay -clock clk_i -min $out_min $port
}

# Reset
# The integrator's synchronizer releases rst_ni on a clk_i edge, so it gets
# the input budget. Until placement the reset is one unbuffered net to every
# register, whose estimated delay would dominate synthesis, so its paths are
# cut here. The layout hook syn/time_reset.tcl removes the cut after
# placement, once the net is buffered, so recovery and removal are signed off.
set_input_delay -clock clk_i -max $in_max [get_ports rst_ni]
set_input_delay -clock clk_i -min $in_min [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
