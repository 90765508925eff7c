set blocks $::env(JV_BLOCK_MODULES)

proc cell_paths {type} {
  set paths {}
  foreach path [tee -q -s result.string select -list t:$type] {
    set split [string first / $path]
    lappend paths [string range $path 0 [expr {$split - 1}]] [string range $path [expr {$split + 1}] end]
  }
  return $paths
}

proc cell_selection {parent cell} {
  regsub -all {[][*?\\]} "$parent/$cell" {\\&} selection
  return $selection
}

proc has_params {parent cell params} {
  foreach {name value} $params {
    if {[catch {rtlil::get_param -int $parent $cell $name} actual] || $actual != $value} {
      return 0
    }
  }
  return 1
}

set layouts {}
set modules {}
foreach {layout module params} $blocks {
  lappend layouts $layout
  lappend modules $module
}
set modules [lsort -unique $modules]

# every module of the flow's design is elaborated and its instances have lost their
# parameters, so the design is read again with the blocks' modules as black boxes, which
# keep them, to find the layout of each instance.
design -push
set blackboxes [env_var_or_empty SYNTH_BLACKBOXES]
set ::env(SYNTH_BLACKBOXES) [concat $blackboxes $modules]
read_design_sources
set ::env(SYNTH_BLACKBOXES) $blackboxes

# a module laid out under its own name must match its layout. An instance of a module
# laid out at given parameters that match none of its layouts stays logic.
set retyped {}
set counts {}
foreach module $modules {
  foreach {parent cell} [cell_paths $module] {
    set found {}
    foreach {layout block_module params} $blocks {
      if {$block_module eq $module && [has_params $parent $cell $params]} {
        lappend found $layout
      }
    }
    if {[llength $found] > 1} {
      error "$parent/$cell: $module has the parameters of the layouts [join $found {, }]"
    } elseif {$found ne ""} {
      lappend retyped $parent $cell $found
      dict incr counts $found
    } elseif {$module in $layouts} {
      error "$parent/$cell: $module at other parameters than its layout"
    } else {
      puts "$parent/$cell: $module at the parameters of no layout stays logic"
    }
  }
}
design -pop

foreach {layout module params} $blocks {
  if {![dict exists $counts $layout]} {
    error "$layout: no instance in $::env(DESIGN_NAME)"
  }
  puts "$layout: [dict get $counts $layout] instances of $module"
}

# each block is the liberty cell of its abstract, with the port widths of its instances
read_liberty -setattr liberty_cell -lib {*}$::env(JV_BLOCK_LIBS)
foreach {parent cell layout} $retyped {
  select -assert-count 1 [cell_selection $parent $cell]
  chtype -set $layout [cell_selection $parent $cell]
}
logger -werror {Resizing cell port}
hierarchy -check -top $::env(DESIGN_NAME)
