-f rtl/common/common.f
-f rtl/demap/demap.f
dv/unit/decoded/pbd_demap_decoded_tb.sv
