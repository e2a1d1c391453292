-f rtl/top/top.f
dv/common/pbd_tb_assert_hold.sv
dv/top/pbd_tb_if.sv
dv/top/pbd_tb_debug_if.sv
dv/top/pbd_tb_pkg.sv
dv/top/pbd_tb_debug_pkg.sv
dv/top/pbd_tb_timeline.sv
dv/top/pbd_top_tb.sv
