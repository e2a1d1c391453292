-f rtl/common/common.f
-f rtl/csr/csr.f
dv/common/pbd_tb_assert_hold.sv
dv/common/pbd_apb_tb_pkg.sv
dv/common/pbd_apb_if.sv
dv/common/pbd_apb_checker.sv
dv/unit/csr/pbd_csr_tb.sv
