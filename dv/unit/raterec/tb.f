-f rtl/common/common.f
-f rtl/demap/demap.f
dv/common/pbd_tb_assert_hold.sv
dv/unit/raterec/pbd_raterec_tb.sv
