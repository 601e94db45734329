# clock, port delays and exceptions of synthesis
source [file join [file dirname $::env(SDC_FILE)] ptd.sdc]

# drive and load at the ports
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

set_clock_uncertainty -setup 0.1 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]
