# ASAP7 libraries count time in picoseconds.
set clk_period 1875
set io_max_pct 0.30
set io_min_pct 0.05

# CLOCKS
# The egress unit takes its datapath clock on eg_clk_i, which the top level drives from
# clk_i through the egress clock gate. Both ports carry one clock here, so paths between
# them are timed in a single cycle as they are at the top level.
create_clock -name clk -period $clk_period [get_ports -quiet {clk_i eg_clk_i}]

# PORT DELAYS
# A unit's neighbours take 30 percent of the period at most and at least 5 percent
# to launch, as the link layers do at the top level. The unit reset comes from the
# core reset synchronizer and is timed like any other input.
set_input_delay -max [expr {$clk_period * $io_max_pct}] -clock clk [all_inputs -no_clocks]
set_input_delay -min [expr {$clk_period * $io_min_pct}] -clock clk [all_inputs -no_clocks]
set_output_delay -max [expr {$clk_period * $io_max_pct}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
