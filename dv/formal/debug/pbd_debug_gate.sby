[tasks]
prove
bmc
write_prove
read_prove

[options]
prove: mode prove
write_prove: mode prove
read_prove: mode prove
bmc: mode bmc
bmc: depth 30

[engines]
prove: abc pdr
write_prove: abc pdr
read_prove: abc pdr
bmc: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -D FORMAL pbd_pkg.sv pbd_debug_pkg.sv pbd_debug_gate.sv pbd_debug_gate_formal.sv --top pbd_debug_gate_formal
prove: prep -top pbd_debug_gate_formal
bmc: read_slang -D SYNTHESIS pbd_pkg.sv pbd_debug_pkg.sv pbd_debug_gate.sv pbd_debug_gate_formal.sv --top pbd_debug_gate_formal
bmc: prep -top pbd_debug_gate_formal
write_prove: read_slang -D SYNTHESIS pbd_pkg.sv pbd_debug_pkg.sv pbd_debug_gate.sv pbd_debug_write_gate.sv pbd_debug_write_gate_formal.sv --top pbd_debug_write_gate_formal
write_prove: prep -top pbd_debug_write_gate_formal
read_prove: read_slang -D SYNTHESIS -D FORMAL -I . pbd_pkg.sv pbd_debug_pkg.sv pbd_debug_gate.sv pbd_debug_read_gate.sv pbd_debug_read_gate_props.sv pbd_debug_read_gate_formal.sv --top pbd_debug_read_gate_formal
read_prove: prep -top pbd_debug_read_gate_formal

[files]
../../../rtl/common/pbd_pkg.sv
../../../rtl/debug/pbd_debug_pkg.sv
../../../rtl/debug/pbd_debug_gate.sv
../../../rtl/debug/pbd_debug_read_gate.sv
../../../rtl/debug/pbd_debug_write_gate.sv
../pbd_formal_defs.svh
pbd_debug_gate_formal.sv
pbd_debug_write_gate_formal.sv
pbd_debug_read_gate_props.sv
pbd_debug_read_gate_formal.sv
