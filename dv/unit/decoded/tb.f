-f rtl/common/common.f
-f rtl/demap/demap.f
dv/common/pbd_tb_assert_hold.sv
dv/unit/decoded/pbd_demap_decoded_tb.sv
