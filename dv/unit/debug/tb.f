-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/debug/debug.f
dv/common/pbd_tb_assert_hold.sv
dv/common/pbd_apb_tb_pkg.sv
dv/common/pbd_apb_if.sv
dv/common/pbd_apb_checker.sv
dv/unit/debug/pbd_debug_tb.sv
