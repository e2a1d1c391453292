`verilator_config
// Coverage exclusions, each with its reason. Line and branch figures are taken over rtl/
// only, so testbench code is filtered out by make coverage and needs no entry here.

// Simulator library, not part of the design
coverage_off -file "*verilated_std.sv"
