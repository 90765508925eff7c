add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# blocks by the layer of their power stripes, M6 for a part or a unit laid out whole and
# M7 for a unit laid out with its parts as macros
set blocks [dict create M6 {} M7 {}]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set term [$master findMTerm VDD]
  if {![$master isBlock] || $term eq "NULL"} {
    continue
  }
  foreach pin [$term getMPins] {
    foreach box [$pin getGeometry] {
      set layer [[$box getTechLayer] getName]
      if {[dict exists $blocks $layer] && [$master getName] ni [dict get $blocks $layer]} {
        dict lappend blocks $layer [$master getName]
      }
    }
  }
}
set top_layer [expr {[dict get $blocks M7] eq "" ? "M7" : "M8"}]

# the platform's standard cell grid, with straps over the whole core on M7, and on M8 too
# where a block has M7 stripes
define_pdn_grid -name {top} -voltage_domains {CORE} -pins $top_layer
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}
if {$top_layer eq "M8"} {
  add_pdn_stripe -grid {top} -layer {M8} -width {0.4} -spacing {0.1} -pitch {10.8} -offset {1.0}
  add_pdn_connect -grid {top} -layers {M7 M8}
}

# each block's stripes meet the straps of the layer above. The core grid runs up to the
# blocks without a halo, so that the rows of a narrow channel between two blocks keep their
# straps (PDN-0179).
foreach layer {M6 M7} above {M7 M8} {
  if {[dict get $blocks $layer] ne ""} {
    define_pdn_grid -name "blocks_$layer" -voltage_domains {CORE} -macro \
      -cells [dict get $blocks $layer] -halo {0 0 0 0}
    add_pdn_connect -grid "blocks_$layer" -layers [list $layer $above]
  }
}

# memory macros, as in the platform's grid
define_pdn_grid -name {rams} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {rams} -layers {M4 M5}
define_pdn_grid -name {rams_rotated} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {rams_rotated} -layers {M4 M5}
