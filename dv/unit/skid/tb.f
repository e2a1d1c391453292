rtl/common/pbd_skid.sv
dv/unit/skid/pbd_skid_tb.sv
