# core clock
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk]

# port delays: outside logic takes a fifth of the period on each side, and the minimum
# delays leave the neighbouring flops 0.4 ns of hold margin
set io_max [expr {$clk_period * 0.2}]
set io_min 0.4
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]

# rst_n is asserted asynchronously and released through the reset synchronizer, so no
# timed path starts at the port
set_false_path -from [get_ports rst_n]

# the sideband receive pins change with the far die's clock and reach only the first
# flop of their two-flop synchronizer, so no delay of theirs is meaningful
set_false_path -from [get_ports {sb_rx_clk sb_rx_data}]

# the reset tree is not buffered before placement, so its recovery and removal checks
# say nothing yet: only data pins are timed
set_false_path -to [all_registers -async_pins]
