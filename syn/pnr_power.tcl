source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

proc bounds {box} {
  list [$box xMin] [$box yMin] [$box xMax] [$box yMax]
}

proc overlaps {a b} {
  lassign $a ax0 ay0 ax1 ay1
  lassign $b bx0 by0 bx1 by1
  expr {$ax0 < $bx1 && $bx0 < $ax1 && $ay0 < $by1 && $by0 < $ay1}
}

# vias of the grid, each with the two layers it joins
proc grid_vias {net} {
  set vias {}
  foreach swire [$net getSWires] {
    foreach box [$swire getWires] {
      if {![$box isVia]} {
        continue
      }
      set via [$box getTechVia]
      if {$via eq "NULL"} {
        set via [$box getBlockVia]
      }
      lappend vias [list [[$via getBottomLayer] getName] [[$via getTopLayer] getName] [bounds $box]]
    }
  }
  return $vias
}

# a supply pin of a macro is on the grid where a via of the grid lands on one of its shapes
foreach net_name {VDD VSS} {
  puts "== power $net_name"
  set net [$block findNet $net_name]
  set vias [grid_vias $net]
  foreach inst $macros {
    set outline [bounds [$inst getBBox]]
    set near {}
    foreach entry $vias {
      if {[overlaps [lindex $entry 2] $outline]} {
        lappend near $entry
      }
    }
    set landed 0
    foreach iterm [$inst getITerms] {
      if {[$iterm getNet] ne $net} {
        continue
      }
      foreach shape [$iterm getGeometries] {
        set layer [[lindex $shape 0] getName]
        set rect [bounds [lindex $shape 1]]
        foreach entry $near {
          lassign $entry bottom top box
          if {$layer in [list $bottom $top] && [overlaps $box $rect]} {
            incr landed
          }
        }
      }
    }
    puts "[$inst getName] [[$inst getMaster] getName] $landed"
  }

  # every shape and instance of the net reaches its pins. Before routing only the fixed
  # instances are checked, because the cells still stand where the floorplan put them.
  set flags [expr {[design_is_routed] ? {} : {-floorplanning}}]
  set connected [expr {![catch {check_power_grid -net $net_name {*}$flags}]}]
  puts "== grid $net_name $connected"
}
puts "== end"
