[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -D SYNTHESIS pbd_pkg.sv pbd_debug_pkg.sv pbd_debug_gate.sv pbd_debug_gate_formal.sv --top pbd_debug_gate_formal
prep -top pbd_debug_gate_formal

[files]
../../../rtl/common/pbd_pkg.sv
../../../rtl/debug/pbd_debug_pkg.sv
../../../rtl/debug/pbd_debug_gate.sv
pbd_debug_gate_formal.sv
