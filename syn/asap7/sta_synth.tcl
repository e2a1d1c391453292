# Static timing of a synthesized netlist at the slow corner

set platform $::env(FLOW_HOME)/platforms/asap7
set reports $::env(PBD_REPORTS)

# Read the slow-corner cells and the memory macros
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
foreach lib [glob $platform/lib/NLDM/fake*.lib] {
  read_liberty $lib
}
read_verilog $::env(PBD_NETLIST)
link_design $::env(PBD_DESIGN)
read_sdc $::env(PBD_ROOT)/syn/asap7/constraint.sdc

# Write the constraints as applied
puts "sta: writing reports to $reports"
write_sdc $reports/sta_constraints.sdc

# Report the worst paths and every failing endpoint with its worst path
puts "sta: worst paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary > $reports/sta_paths.txt
report_checks -path_delay max -group_path_count 5 -format full > $reports/sta_worst_full.txt
puts "sta: failing endpoints"
report_checks -path_delay max -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0 \
  -format summary > $reports/sta_failing.txt

# Report the totals
report_worst_slack -max > $reports/sta_summary.txt
report_wns -max >> $reports/sta_summary.txt
report_tns -max >> $reports/sta_summary.txt
puts "sta: done"
