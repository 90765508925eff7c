# 480 MHz, times in picoseconds
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# the neighbouring logic spends 30 percent of the cycle on each side
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] [all_inputs -no_clocks]
set_input_delay -clock clk -min 40 [all_inputs -no_clocks]

# a receiving flop holds for 20 ps
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]

# the block's rst_ni is asynchronous and is released through jv_rst_sync, so only the
# synchronized reset is timed. A unit's rst_ni is that synchronized reset and is timed
# like any other input.
if {$::env(DESIGN_NAME) eq "jv_venc"} {
  set_false_path -from [get_ports rst_ni]
}
