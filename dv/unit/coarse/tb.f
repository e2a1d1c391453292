-f rtl/common/common.f
-f rtl/detect/detect.f
dv/unit/coarse/pbd_coarse_tb.sv
