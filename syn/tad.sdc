# Tadcaster-NPU timing constraints, 400 MHz on ASAP7 (times in ps)

# Clock
set tad_clk_period 2500
create_clock -name clk -period $tad_clk_period [get_ports clk]

# Port budgets
# We assume the SoC registers both AXI ports on its side, so the far end gets
# 30% of the cycle and our own port logic the rest. The minimum delays are
# for hold at the fast corner.
set tad_in_max [expr {0.3 * $tad_clk_period}]
set tad_in_min 50
set tad_out_max [expr {0.3 * $tad_clk_period}]
set tad_out_min 0

set tad_data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $tad_in_max $tad_data_inputs
set_input_delay -clock clk -min $tad_in_min $tad_data_inputs
set_output_delay -clock clk -max $tad_out_max [all_outputs]
set_output_delay -clock clk -min $tad_out_min [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $tad_data_inputs
set_load 2.0 [all_outputs]

# Reset
# The reset input is asserted asynchronously and released through the
# two-flop synchronizer, so no path from the port is timed.
set_false_path -from [get_ports rst_n]
