rtl/timeplan/pbd_timeplan_pkg.sv
rtl/timeplan/pbd_timeplan_divide.sv
rtl/timeplan/pbd_timeplan_frame_check.sv
rtl/timeplan/pbd_timeplan_fetch.sv
rtl/timeplan/pbd_timeplan_check.sv
rtl/timeplan/pbd_timeplan_capacity.sv
rtl/timeplan/pbd_timeplan_contexts.sv
rtl/timeplan/pbd_timeplan_decide.sv
rtl/timeplan/pbd_timeplan.sv
