# Core clock, 400 MHz. ASAP7 libraries count time in picoseconds.
set clock_port clk
set clock_period 2500
create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 100 [get_clocks core_clk]

# Port budgets: a port shares the cycle with logic in the next block
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]
set_input_delay -clock core_clk -max [expr {0.3 * $clock_period}] $data_inputs
set_input_delay -clock core_clk -min 20 $data_inputs
set_output_delay -clock core_clk -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock core_clk -min 20 [all_outputs]

# The reset is asserted asynchronously and released by a synchronizer at the
# top. It reaches the flops unbuffered until placement, so it is kept out of
# data timing here and checked as recovery and removal after the clock tree.
set_false_path -from [get_ports rst_n]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
