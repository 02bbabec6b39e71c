# Reset timing and a second hold repair, once the clock tree is in.

# RESET RELEASE
# The SDC keeps the release, from rst_n or from the block's own synchronizer,
# out of timing while its net reaches every flop without buffers. By now the
# net has its buffers, so the exceptions are taken back and the release is
# checked as recovery and removal from here on.
unset_path_exceptions -from [get_ports rst_n]
set reset_sync_cells [get_cells -quiet u_reset_sync.*]
if { [llength $reset_sync_cells] > 0 } {
  unset_path_exceptions -from $reset_sync_cells
}

# HOLD REPAIR
# The repair of the flow stops after a fifth of the design in hold buffers.
# The register-file macros ask 50 ps of hold on every input pin, which takes
# more than that on a block with several of them, so hold is repaired again
# here with a higher cap, and the new buffers are legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
