-f rtl/common/common.f
-f rtl/timeplan/timeplan.f
dv/unit/timeplan/pbd_timeplan_tb_memory.sv
dv/unit/timeplan/pbd_timeplan_tb.sv
