# Static timing of a synthesized netlist at the slow corner

set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib [glob $platform/lib/NLDM/*RVT_SS*.lib*] {
  read_liberty $lib
}
foreach lib [glob $platform/lib/NLDM/fake*.lib] {
  read_liberty $lib
}
read_verilog $::env(PBD_NETLIST)
link_design $::env(PBD_DESIGN)
read_sdc $::env(PBD_ROOT)/syn/asap7/constraint.sdc

# Reset is not buffered before placement, so its paths are left to the layout
set_false_path -from [get_ports i_rst_n]

report_checks -path_delay max -group_path_count 5 -format end
report_worst_slack -max
report_tns
