-f rtl/common/common.f
dv/unit/ram/pbd_ram_tb.sv
