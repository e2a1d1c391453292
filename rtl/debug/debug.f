rtl/debug/pbd_debug_pkg.sv
rtl/debug/pbd_debug_gate.sv
rtl/debug/pbd_debug_read_gate.sv
rtl/debug/pbd_debug_write_gate.sv
rtl/debug/pbd_debug_net.sv
rtl/debug/pbd_debug_monitor.sv
rtl/debug/pbd_debug_monitors.sv
rtl/debug/pbd_debug_readout.sv
rtl/debug/pbd_debug.sv
