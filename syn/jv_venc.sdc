# 480 MHz, times in picoseconds
set clock_period 2083
# a part without a clock port (jv_huff_rom, the constant default tables) is timed against a
# virtual clock of the same period, so its ports keep the budgets below
if {[llength [get_ports -quiet clk_i]]} {
  create_clock -name clk -period $clock_period [get_ports clk_i]
} else {
  create_clock -name clk -period $clock_period
}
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
