# gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS
lassign $argv top file_list sdc out threads
set kit $env(PDK_ROOT)/ihp-sg13g2/libs.ref

proc list_files {file_list} {
  set files {}
  set handle [open $file_list]
  foreach line [split [read $handle] \n] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend files {*}[list_files [string trim [string range $line 3 end]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# slow corner, standard cells first for the units
read_liberty $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty [lsort [glob $kit/sg13g2_sram/lib/*_slow_1p08V_125C.lib]]
read_lef $kit/sg13g2_stdcell/lef/sg13g2_tech.lef
read_lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# the layout platform's own barred and tie cells
set_dont_use {sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2}
set_tie_cells -high {sg13g2_tiehi L_HI} -low {sg13g2_tielo L_LO}
set_port_buffer sg13g2_buf_1

set_thread_count $threads
set_design_rules -same_polarity

# units kept whole with the ports of their text, for the equivalence check unit by unit
if {[info exists ::env(SYNTH_KEEP_MODULES)] && $::env(SYNTH_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -ports {*}$::env(SYNTH_KEEP_MODULES)
}
set_reset_inputs rst_n
read_rtl -top $top -define PTD_SRAM_MACROS {*}[list_files $file_list]
read_sdc $sdc

# inner stages guide the equivalence check
synthesize -removed $out/removed.tsv -stages $out/stages

report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage > $out/cells.rpt
report_checks -path_count 50 -format end > $out/setup_ends.rpt
report_checks -path_count 5 > $out/setup_paths.rpt
report_estimate -path_count 4 > $out/estimate.rpt
write_netlist $out/$top.v
