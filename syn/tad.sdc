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
# The reset input is asserted asynchronously and released through the
# two-flop synchronizer, so no path from the port is timed.
set_false_path -from [get_ports rst_n]
