+define+PBD_TB_DUT=pbd_tb_stub
dv/common/pbd_tb_assert_hold.sv
dv/top/pbd_tb_if.sv
dv/top/pbd_tb_debug_if.sv
dv/top/pbd_tb_pkg.sv
dv/top/pbd_tb_debug_pkg.sv
dv/top/selftest/pbd_tb_stub.sv
dv/top/pbd_top_tb.sv
