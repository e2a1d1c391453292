-f rtl/common/common.f
-f rtl/demap/demap.f
dv/unit/raterec/pbd_raterec_tb.sv
