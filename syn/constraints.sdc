# Core clock, 400 MHz. ASAP7 libraries count time in picoseconds.
set clock_port clk
set clock_period 2500
create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Ports are timed against the registers of the neighbouring blocks, which sit
# on this clock behind a tree of their own. In layout the port delays refer to
# a virtual copy of the clock that follows the tree of the block, so that a
# port path starts or ends where such a register would. Synthesis has ideal
# clocks, where the copy would equal the clock itself, and its estimate is
# kept on the clock itself.
if {[llength [info commands ord::get_db_block]] > 0} {
  set port_clock core_clk_ports
  create_clock -name $port_clock -period $clock_period
} else {
  set port_clock core_clk
}

# The setup figure holds the period jitter. Hold is checked on one edge, where
# that jitter cancels, so its figure is a margin for on-chip variation.
set_clock_uncertainty -setup 100 [all_clocks]
set_clock_uncertainty -hold 30 [all_clocks]

# Port budgets: a port shares the cycle with logic in the next block
set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay -clock $port_clock -max [expr {0.3 * $clock_period}] $inputs
set_input_delay -clock $port_clock -min 20 $inputs
set_output_delay -clock $port_clock -max [expr {0.3 * $clock_period}] [all_outputs]
set_output_delay -clock $port_clock -min 20 [all_outputs]

# The reset is asserted asynchronously and released by a synchronizer at the
# top. It reaches the flops unbuffered until placement, so it is kept out of
# timing here. Layout takes this exception back after the clock tree and checks
# the release as recovery and removal (syn/after_clock_tree.tcl).
set_false_path -from [get_ports rst_n]

# A block with a synchronizer of its own (u_reset_sync) clears its flops from
# that synchronizer's output, a net of about 100,000 loads in nks_top. That net
# is kept out of timing until the clock tree in the same way.
set reset_sync_cells [get_cells -quiet u_reset_sync.*]
if {[llength $reset_sync_cells] > 0} {
  set_false_path -from $reset_sync_cells
}

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
