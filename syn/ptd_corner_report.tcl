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

# hold buffers and the endpoints behind them, grouped by the instance path of the endpoint at each depth, and
# the share that an input port feeds, whose delays count from the clock's source and so meet the whole tree
proc hold_groups {report pattern} {
  set buffers [get_cells -quiet $pattern]
  puts $report "hold_buffers [llength $buffers] $pattern"
  if {[llength $buffers] == 0} {
    puts $report "hold_endpoints 0"
    puts $report "hold_endpoints_from_ports 0"
    return
  }
  set names {}
  foreach cell [get_fanout -from [get_pins -of_objects $buffers -filter "direction == output"] \
      -endpoints_only -only_cells] {
    set name [get_full_name $cell]
    if {$name ne "" && ![string match $pattern $name]} {
      lappend names $name
    }
  }
  puts $report "hold_endpoints [llength $names]"

  set port_buffers {}
  foreach buffer $buffers {
    set net [get_nets -quiet -of_objects [get_pins -of_objects $buffer -filter "direction == input"]]
    if {[llength [get_ports -quiet -of_objects $net]] > 0} {
      lappend port_buffers $buffer
    }
  }
  set from_ports 0
  if {[llength $port_buffers] > 0} {
    foreach cell [get_fanout -from [get_pins -of_objects $port_buffers -filter "direction == output"] \
        -endpoints_only -only_cells] {
      set name [get_full_name $cell]
      if {$name ne "" && ![string match $pattern $name]} {
        incr from_ports
      }
    }
  }
  puts $report "hold_endpoints_from_ports $from_ports"

  foreach depth {1 2 3} {
    array unset groups
    foreach name $names {
      set parts [split $name .]
      if {[llength $parts] > $depth} {
        incr groups([join [lrange $parts 0 [expr {$depth - 1}]] .])
      }
    }
    set rows {}
    foreach prefix [array names groups] {
      lappend rows [list $prefix $groups($prefix)]
    }
    foreach row [lrange [lsort -integer -decreasing -index 1 $rows] 0 11] {
      puts $report "hold_group $depth [lindex $row 1] [lindex $row 0]"
    }
  }
}
if {[catch {hold_groups $report $::env(PTD_HOLD_BUFFERS)} message]} {
  puts $report "hold_groups_failed [string map {\n { }} $message]"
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

# clock tree skew at each corner
foreach corner $::env(CORNERS) {
  set report [open $report_file a]
  puts $report "clock_skew $corner"
  close $report
  report_clock_skew -setup -scenes $corner >> $report_file
}

# power
foreach corner $::env(CORNERS) {
  set report [open $report_file a]
  puts $report "power $corner"
  close $report
  report_power -scene $corner >> $report_file
}
