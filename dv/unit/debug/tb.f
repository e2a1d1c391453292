-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/debug/debug.f
dv/unit/debug/pbd_debug_tb.sv
