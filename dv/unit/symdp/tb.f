-f rtl/common/common.f
-f rtl/symdp/symdp.f
rtl/debug/pbd_debug_pkg.sv
rtl/debug/pbd_debug_gate.sv
dv/unit/symdp/pbd_symdp_tb.sv
