# pre-placement timing of the synthesized netlist at every corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  incr cells
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}
puts "== cells $cells"
puts "== macros $macros"
report_design_area

# the asynchronous group holds the unbuffered reset tree until placement
foreach corner $::env(CORNERS) {
  puts "== setup $corner"
  report_checks -path_delay max -scenes $corner -format slack_only
  puts "== hold $corner"
  report_checks -path_delay min -scenes $corner -format slack_only
  puts "== paths $corner"
  report_checks -path_delay max -scenes $corner -path_group clk -group_path_count 5 -format end
  report_checks -path_delay max -scenes $corner -path_group clk -fields {fanout cap slew} -digits 1
}
puts "== end"
