`verilator_config

// The package holds sizes for every unit and for reduced proof builds, so not every
// parameter is used in every build.
lint_off -rule UNUSEDPARAM -file "*/pbd_pkg.sv"
