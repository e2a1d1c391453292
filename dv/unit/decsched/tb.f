-f rtl/common/common.f
-f rtl/output/output.f
dv/unit/decsched/pbd_decsched_tb.sv
