# ============================================================================
# constraints.sdc
# Clock and port timing of every unit
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# ASAP7 libraries count time in picoseconds, so 3000 is 3.000 ns (333.33 MHz).
set clk_period 3000.0

create_clock -name clk -period $clk_period [get_ports clk]

# A reset edge comes from a register on this clock, so the paths that it
# starts through the set and clear pins of the registers it resets are timed
# like any other. The timer skips those arcs unless told, and write_sdc
# carries the setting into the constraints of every later layout step.
set sta_preset_clear_arcs_enabled 1

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Every unit sits between registered neighbours on the same clock. A port
# gets a fifth of the period outside the unit at the slow corner, and at
# least one flip-flop's clock-to-output time at the fast corner.
set input_max  [expr {$clk_period * 0.20}]
set input_min  [expr {$clk_period * 0.02}]
set output_max [expr {$clk_period * 0.20}]
set output_min [expr {$clk_period * 0.00}]

set data_inputs  [all_inputs -no_clocks]
set plain_inputs [get_ports -filter "direction == input && name != clk && name != rst_n" *]

set_input_delay  -clock clk -max $input_max  $data_inputs
set_input_delay  -clock clk -min $input_min  $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# A data port is launched by a register of the neighbouring unit, whose
# clock comes through a tree like this unit's own. Counted from an ideal
# edge, the minimum delay makes hold repair pad every port-fed register by
# the whole tree. Once the tree is built, layout adds to the minimum input
# delay of the data ports (not the reset) the smallest clock latency of the
# unit's own registers at the fast corner (cts_hold.tcl).

# The reset comes from a synchronizer through a tree that layout builds, so
# it gets no driving cell here.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $plain_inputs
set_load 2.0 [all_outputs]
