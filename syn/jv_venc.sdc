# 480 MHz, times in picoseconds
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# rst_ni is asynchronous and is released through jv_rst_sync inside the block,
# so only the synchronized reset is timed
set_false_path -from [get_ports rst_ni]

# the neighbouring blocks spend 30 percent of the cycle on each side
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}
set_input_delay -clock clk -max [expr {0.30 * $clock_period}] $data_inputs
set_input_delay -clock clk -min 40 $data_inputs

# a receiving flop holds for 20 ps
set_output_delay -clock clk -max [expr {0.30 * $clock_period}] [all_outputs]
set_output_delay -clock clk -min -20 [all_outputs]
