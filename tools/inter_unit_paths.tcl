# Worst paths out of each unit of a synthesized nks_top, for
# inter_unit_paths.py: gatesyn tools/inter_unit_paths.tcl NETLIST SLACK_LIMIT UNIT...
set netlist [lindex $argv 0]
set slack_limit [lindex $argv 1]
set units [lrange $argv 2 end]

# LIBRARIES AND NETLIST
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach lib [lsort [concat [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]]] {
  read_liberty $lib
}
read_verilog $netlist
link_design -as_written nks_top
read_sdc syn/constraints.sdc

# Worst slack of the whole netlist, the reset synchronizer included
puts "WORST"
report_worst_slack -as_given

# PATHS BY SOURCE UNIT
# Every endpoint reached from a unit within the slack limit, with its worst
# path from that unit
foreach unit $units {
  puts "UNIT $unit"
  report_checks -as_given -from [get_cells -regexp "${unit}\\..*"] -path_count 1000000 \
    -slack_max $slack_limit -format full
}
puts "UNITS DONE"
