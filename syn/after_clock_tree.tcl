# Reset timing and a second hold repair, once the clock tree is in.

# RESET RELEASE
# The SDC keeps rst_n out of timing while its net reaches every flop without
# buffers. By now the net has its buffers, so the exception is taken back and
# the release is checked as recovery and removal from here on.
unset_path_exceptions -from [get_ports rst_n]

# HOLD REPAIR
# The repair of the flow stops after a fifth of the design in hold buffers.
# The register-file macros ask 50 ps of hold on every input pin, which takes
# more than that on a block with several of them, so hold is repaired again
# here with a higher cap, and the new buffers are legalized.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
