# routed timing at every corner from the extracted parasitics of the final report
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# logic cells and macros, without fill, decap, tap and antenna cells
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isBlock]} {
    incr macros
  } elseif {[string match CORE* $type] && $type ni {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL}} {
    incr cells
  }
}
puts "== cells $cells"
puts "== macros $macros"
report_design_area

puts "== routed [design_is_routed]"

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "== unrouted $unrouted"

# every path group, the recovery and removal checks of the buffered reset included
foreach corner $::env(CORNERS) {
  puts "== setup $corner"
  report_checks -path_delay max -scenes $corner -format slack_only
  puts "== hold $corner"
  report_checks -path_delay min -scenes $corner -format slack_only
  puts "== paths $corner"
  report_checks -path_delay max -scenes $corner -fields {fanout cap slew} -digits 1
  report_checks -path_delay min -scenes $corner -fields {fanout cap slew} -digits 1
}
puts "== end"
