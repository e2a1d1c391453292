# Event network: every gate sees a stop, continue or step EVENT_LATENCY cycles after its source
# cycle, and a stop wins over a continue or step of the same cycle, at all 33 gates, unbounded
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . pbd_pkg.sv pbd_debug_pkg.sv pbd_debug_net.sv pbd_debug_net_props.sv pbd_debug_net_formal.sv --top pbd_debug_net_formal
prep -top pbd_debug_net_formal

[files]
../../../rtl/common/pbd_pkg.sv
../../../rtl/debug/pbd_debug_pkg.sv
../../../rtl/debug/pbd_debug_net.sv
../pbd_formal_defs.svh
pbd_debug_net_props.sv
pbd_debug_net_formal.sv
