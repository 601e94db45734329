set report_file $::env(REPORTS_DIR)/6_corners.rpt
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# parasitics of the routed metal for every timing below; the tool bindings may name a leaner way to hand
# them to the timer, else they pass through a SPEF as in the flow's own final step
set rules $::env(PTD_RCX_RULES)
if {[info exists ::env(PTD_EXTRACT_TCL)] && $::env(PTD_EXTRACT_TCL) ne ""} {
  source $::env(PTD_EXTRACT_TCL)
} else {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $rules
  write_spef $::env(RESULTS_DIR)/6_final.spef
  read_spef $::env(RESULTS_DIR)/6_final.spef
}
set report [open $report_file w]
puts $report "parasitics extracted [file tail $rules]"

proc area_um2 {rect dbu} {
  expr {double([$rect dx]) * [$rect dy] / $dbu / $dbu}
}

# floorplan
set die [$block getDieArea]
set core [$block getCoreArea]
puts $report [format "die %.2f x %.2f um" [expr {double([$die dx]) / $dbu}] [expr {double([$die dy]) / $dbu}]]
puts $report [format "die_area %.0f um2" [area_um2 $die $dbu]]
puts $report [format "core_area %.0f um2" [area_um2 $core $dbu]]

# cells and macros, fill cells left out
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller]} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "cell_area %.0f um2" $cell_area]
puts $report [format "macro_area %.0f um2" $macro_area]
puts $report [format "utilization %.1f %%" [expr {100.0 * ($cell_area + $macro_area) / [area_um2 $core $dbu]}]]

# slack at each corner, recovery and removal counted in setup and hold
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack -scene $corner -$min_max]
    set total [sta::total_negative_slack -scene $corner -$min_max]
    puts $report [format "%s %s worst_slack %.4f total_negative_slack %.4f ns" $corner $check $worst $total]
  }
  foreach {check min_max} {recovery max removal min} {
    set paths [find_timing_paths -path_group asynchronous -scenes $corner -path_delay $min_max \
      -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "$corner $check no_paths"
    } else {
      puts $report [format "%s %s worst_slack %.4f ns" $corner $check [get_property [lindex $paths 0] slack]]
    }
  }
}

# hold buffers and the endpoints behind them, grouped by the instance path of the endpoint at each depth
set pattern $::env(PTD_HOLD_BUFFERS)
set buffers [get_cells -quiet $pattern]
puts $report "hold_buffers [llength $buffers] $pattern"
set endpoints {}
if {[llength $buffers] > 0} {
  set endpoints [get_fanout -from [get_pins -of_objects $buffers -filter "direction == output"] \
    -endpoints_only -only_cells]
}
set endpoint_names {}
foreach cell $endpoints {
  set name [get_full_name $cell]
  if {$name ne "" && ![string match $pattern $name]} {
    lappend endpoint_names $name
  }
}
puts $report "hold_endpoints [llength $endpoint_names]"
foreach depth {1 2 3} {
  array unset groups
  foreach name $endpoint_names {
    set parts [split $name .]
    if {[llength $parts] <= $depth} {
      continue
    }
    set prefix [join [lrange $parts 0 [expr {$depth - 1}]] .]
    incr groups($prefix)
  }
  set rows {}
  foreach prefix [array names groups] {
    lappend rows [list $prefix $groups($prefix)]
  }
  foreach row [lrange [lsort -integer -decreasing -index 1 $rows] 0 11] {
    puts $report "hold_group $depth [lindex $row 1] [lindex $row 0]"
  }
}

# supply nets reach every cell and macro pin
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net -error_file $::env(REPORTS_DIR)/6_grid_$net.rpt}]} {
    puts $report "power_grid $net cut"
  } else {
    puts $report "power_grid $net connected"
  }
}
close $report

# power
foreach corner $::env(CORNERS) {
  set report [open $report_file a]
  puts $report "power $corner"
  close $report
  report_power -scene $corner >> $report_file
}
