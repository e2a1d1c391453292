`verilator_config

// The package holds sizes for every unit and for reduced proof builds, so not every
// parameter is used in every build.
lint_off -rule UNUSEDPARAM -file "*/pbd_pkg.sv"

// The debug event network is not built yet, so the chip-level event input has no reader.
lint_off -rule UNUSEDSIGNAL -file "*/pbd_top.sv" -match "*i_debug_event*"
