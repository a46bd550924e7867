# Tadcaster-NPU timing constraints, 400 MHz on ASAP7 (times in ps)

# Clock
set tad_clk_period 2500
create_clock -name clk -period $tad_clk_period [get_ports clk]

# Port budgets
# We assume the SoC registers both AXI ports on its side, so the far end gets
# 30% of the cycle and our own port logic the rest. The same budgets stand for
# the neighbours of a unit laid out alone.
set tad_in_max [expr {0.3 * $tad_clk_period}]
set tad_out_max [expr {0.3 * $tad_clk_period}]

# The minimum delays split hold between the two ends of a unit-to-unit path.
# A receiver counts on an input changing no sooner than 50 ps after the edge,
# so every driver must hold its outputs that long, which an output minimum of
# -50 ps asks for. We keep the 50 ps at the inputs rather than set both to
# zero, because the units laid out before had their inputs repaired against
# it (tad_mac among them), so only the outputs need hold repair.
set tad_in_min 50
set tad_out_min [expr {-$tad_in_min}]

# The port delays are given against a virtual clock of the same period, which
# stands for the clock at the registers on the far side. Once the layout has a
# clock tree, the virtual clock is given the tree's latency, because those
# registers hang on a tree like ours. Against the ideal edge at the clock port
# every input would miss hold by the whole insertion delay.
create_clock -name clk_ports -period $tad_clk_period

set tad_data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk_ports -max $tad_in_max $tad_data_inputs
set_input_delay -clock clk_ports -min $tad_in_min $tad_data_inputs
set_output_delay -clock clk_ports -max $tad_out_max [all_outputs]
set_output_delay -clock clk_ports -min $tad_out_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $tad_data_inputs
set_load 2.0 [all_outputs]

# Reset
# Only the two-flop synchronizers take an asynchronous reset: the block's own
# in tad_top, fed by the rst_n pin, and one per lockstep copy in tad_safe,
# which releases its copy two cycles after the primary. We cut the paths into
# their clears alone and find them by register name, so one file serves the
# whole block and every unit without a flag from the flow. In tad_top the
# synchronizer is the only load of rst_n, so nothing from the pin is timed.
# A unit laid out alone gets the synchronized reset at rst_n, which then has
# the port budgets above, so its release is checked for recovery and removal
# at every register and along every data path that it feeds.
set sta_recovery_removal_checks_enabled 1

set tad_sync_pins {}
foreach tad_pin [all_registers -async_pins] {
  if {[string match {*tad_sync_rst_*} [get_full_name $tad_pin]]} {
    lappend tad_sync_pins $tad_pin
  }
}
if {[llength $tad_sync_pins] > 0} {
  set_false_path -to $tad_sync_pins
}
