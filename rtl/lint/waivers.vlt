`verilator_config

// The package holds sizes for every unit and for reduced proof builds, so not every
// parameter is used in every build.
lint_off -rule UNUSEDPARAM -file "*/pbd_pkg.sv"

// The LDPC engine's modules take their lane count as a parameter named after the package
// constant, so that a reduced build for layout can narrow every lane-wide word.
lint_off -rule VARHIDDEN -file "*/ldpc/pbd_ldpc*.sv" -match "*'LANES'*"
