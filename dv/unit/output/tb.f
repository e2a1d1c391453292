-f rtl/common/common.f
-f rtl/output/output.f
dv/unit/output/pbd_output_tb.sv
