-f rtl/common/common.f
-f rtl/detect/detect.f
dv/unit/detect/pbd_detect_tb.sv
