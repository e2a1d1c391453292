-f rtl/common/common.f
-f rtl/demap/demap.f
dv/unit/demap/pbd_demap_tb.sv
