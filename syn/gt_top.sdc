# 384 MHz core clock, ASAP7 time unit ps
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# every port but the clock is synchronous to clk, and the neighbours launch and capture on
# the same clock, so a port gets 30 percent of the period outside the block at most and 50 ps
# of hold at least
set io_max [expr {0.30 * $clock_period}]
set io_min 50
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# rst_n is asynchronous and enters only the reset synchronizer, whose output flop is timed
# as a data path; the reset net itself is left untimed until the layout buffers it
set_false_path -from [get_ports rst_n]
